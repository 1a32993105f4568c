  // COVERAGE TESTS
  string coverage_test_names[$] = '{"slot_load_spill_ties"};

  // Every slot of a used row is written, the empty ones included, so no slot keeps an older image.
  task automatic write_rows_by_slot(int tenant, tb_layout layout);
    tb_beat_t beats[$];
    foreach (layout.row_number[k]) begin
      /*verilator unroll_disable*/
      for (int s = 0; s < SlotsPerRow; s++) begin
        slot_write_beats(tenant, layout.row_number[k], s,
                         rule_image(layout.row_slot[k*SlotsPerRow+s], tenant, layout.row_slot_valid[k*SlotsPerRow+s]),
                         beats);
        send_update(beats);
      end
    end
  endtask

  // SLOT WRITES AND SPILL TIES
  // The rows go in by SLOT_WRITE alone. Every other bucket rule gets two spill copies with a wildcard
  // destination and its priority, one index below it and one above, so a key of that rule ties three
  // ways, twice inside the spill table.
  task automatic test_slot_load_spill_ties();
    tb_rule_t bucket[$];
    tb_rule_t rules[$];
    tb_rule_t probes[$];
    tb_layout layout;
    logic [31:0] active;
    int position[16];
    watchdog(800000);
    reg_write(RegUpdateGap, 2);
    tb_lib::gen_cluster(24, 3, 10, seed, 0, bucket);
    foreach (bucket[i]) begin
      bucket[i].rule_index = 4 * i + 1;
      rules.push_back(bucket[i]);
    end

    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++) begin
      tb_rule_t low;
      tb_rule_t high;
      low = bucket[2*i];
      low.dst_len = 0;
      low.dst_addr = '0;
      low.rule_index = 8 * i;
      low.action = (bucket[2*i].action + 101) % 256;
      high = low;
      high.rule_index = 8 * i + 2;
      high.action = (bucket[2*i].action + 57) % 256;
      // alternate the entry order, so the lower index sits on either side of a pair
      if (i % 2 == 0) begin
        rules.push_back(low);
        rules.push_back(high);
      end else begin
        rules.push_back(high);
        rules.push_back(low);
      end
      probes.push_back(bucket[2*i]);
    end

    msb_positions(10, position);
    layout = tb_lib::spread_layout(rules, position, 10, 0, 0, BUCKET_ROWS, 4);
    check(layout != null, "spill layout failed");
    if (layout == null) return;
    check(layout.spill.size() == 24, $sformatf("%0d rules in the spill list, 24 expected", layout.spill.size()));

    reg_read(RegActiveEpoch, active);
    program_epoch(0, int'(active[0]), layout);
    write_region(0, layout);
    write_rows_by_slot(0, layout);
    write_spill(0, layout);
    fence_barrier(0);
    enable_tenant(0, rules);

    // answers pile up behind a stopped result port
    u_sink.stall = 1'b1;
    push_keys(0, probes, 150, 100);
    push_keys(0, rules, 100, 80);
    repeat (800) @(posedge clk);
    u_sink.stall = 1'b0;
    drain();
    u_sink.ready_percent = 30;
    push_keys(0, probes, 200, 100);
    drain();
    check_counters(0, 1'b1);
  endtask

  initial begin
    wait (started);
    if (test_name == "slot_load_spill_ties") begin
      test_slot_load_spill_ties();
      finish_test();
    end
  end
