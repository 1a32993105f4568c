// INSERT STATES
// An INSERT is taken only with a state of its protocol: SYN_SENT to CLOSE for TCP, UNREPLIED and REPLIED for
// every other protocol. Each taken INSERT creates a connection of its own, which a LOOKUP finds in that state.
task automatic test_insert_states();
  int protocols[3] = '{6, 17, 1};
  logic [31:0] status_word;
  logic [31:0] data;
  int created[3];
  start();

  foreach (protocols[p]) begin
    created[p] = 0;
    for (int state = 0; state < 16; state++) begin
      ct_conn_t c;
      bit allowed;
      allowed = protocols[p] == 6 ? state <= StClose : state == StUnreplied || state == StReplied;
      c = random_conn(4 + p, protocols[p]);
      mailbox_key(c, 1'b0);
      if (!allowed) begin
        reg_write(RegMboxCommand, {24'b0, 4'(state), 2'b0, 2'(CmdInsert)}, RespSlverr);
        continue;
      end
      mailbox_run(CmdInsert, state, status_word);
      ct_check(status_word[6:4] == StatusNew && status_word[11:8] == 4'(state), $sformatf(
               "INSERT of protocol %0d in state %0d: MBOX_STATUS 0x%08h", protocols[p], state, status_word));
      created[p]++;
      mailbox(CmdLookup, c, 0, 0, status_word);
      ct_check(status_word[6:4] == StatusHit && status_word[11:8] == 4'(state), $sformatf(
               "LOOKUP after an INSERT of protocol %0d in state %0d: MBOX_STATUS 0x%08h", protocols[p], state,
               status_word));
    end
  end

  // counts of the tenants
  foreach (protocols[p]) begin
    reg_read(RegCount + 4 * (4 + p), data);
    ct_check(data == created[p], $sformatf("COUNT[%0d] %0d after %0d INSERTs of protocol %0d", 4 + p, data,
                                           created[p], protocols[p]));
  end
endtask

// VICTIM SLOTS
// The victim slot of a MOVE is a counter that advances with every MOVE the scheduler takes, across walks, so
// the slots of successive MOVEs after reset run 0, 1, 2, 3 and wrap. The slot chooses which connection leaves
// a full row, which neither the results nor the events show, so the MOVE port is watched inside the block
// while the full-rows test keeps walks running. A synthesized netlist has no such port, so there the test
// fails at once.
task automatic test_victim_slots();
`ifdef PAC_GATE_NETLIST
  $fatal(1, "TEST FAILED victim_slots: the MOVE port inside the block is not in a netlist");
`else
  bit watching;
  int moves;
  int wrong;
  watching = 1'b1;
  moves = 0;
  wrong = 0;
  fork
    begin
      test_full_rows(2 + random_below(3));
      watching = 1'b0;
    end
    while (watching) begin
      @(posedge clk);
      if (!rst_n) begin
        moves = 0;
      end else if (u_dut.cuckoo_sched_move_valid && u_dut.sched_cuckoo_move_ready) begin
        if (int'(u_dut.cuckoo_sched_move_op.victim_slot) != moves % SlotsPerRow) begin
          if (wrong < 8)
            ct_check(1'b0, $sformatf("MOVE %0d at cycle %0d takes victim slot %0d, slot %0d expected", moves, cycle,
                                     u_dut.cuckoo_sched_move_op.victim_slot, moves % SlotsPerRow));
          wrong++;
        end
        moves++;
      end
    end
  join
  figure("victim_slots_moves", moves);
  ct_check(wrong == 0, $sformatf("%0d of %0d MOVEs with the wrong victim slot", wrong, moves));
  ct_check(moves > 2 * SlotsPerRow, $sformatf("only %0d MOVEs taken, too few to wrap the victim slot", moves));
`endif
endtask

task automatic run_rule_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "insert_states": begin
      watchdog(1000000);
      test_insert_states();
    end
    "victim_slots": begin
      watchdog(1000000);
      test_victim_slots();
    end
    default: found = 1'b0;
  endcase
endtask
