module tb_scoreboard
  import pac_tb_rule_pkg::*;
  import pac_tb_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [SourceCount-1:0]              key_tvalid,
    input logic [SourceCount-1:0]              key_tready,
    input logic [SourceCount-1:0][KeyBits-1:0] key_tdata,
    input logic                                result_tvalid,
    input logic                                result_tready,
    input logic [ ResultBits-1:0]              result_tdata,
    input logic                                update_tvalid,
    input logic                                update_tready,
    input logic                                axil_awready,
    input logic                                axil_wready,
    input logic                                axil_arready,
    input logic                                axil_bvalid,
    input logic                                axil_rvalid,
    input logic [TenantCount-1:0]              key_xoff,
    input logic                                irq
);

  typedef struct {
    tb_port_key_t item;
    longint       accept_cycle;
  } tb_pending_t;

  // STATE
  longint cycle = 0;
  int edges_since_reset = 0;
  tb_version versions[TenantCount][$];
  tb_pending_t pending[SourceCount][$];
  int version_count = 0;

  // STATISTICS
  longint accepted[TenantCount];  // since the last reset
  longint status_count[TenantCount][4];  // since the last reset
  longint results = 0;
  longint mismatches = 0;
  longint latency_count = 0;
  longint latency_sum = 0;
  longint latency_min = 0;
  longint latency_max = 0;
  longint last_latency = 0;
  bit error_allowed = 1'b0;

  // result port tracking
  longint result_valid_since = -1;
  bit result_waiting = 1'b0;
  logic [ResultBits-1:0] result_held;

  function automatic void clear_statistics();
    results = 0;
    latency_count = 0;
    latency_sum = 0;
    latency_min = 0;
    latency_max = 0;
  endfunction

  // VERSIONS
  // A new rule-list version becomes possible now. Earlier versions stay possible until settle().
  function automatic void open_version(int tenant, bit enabled, tb_rule_t rules[$], bit broken = 1'b0);
    tb_version version;
    version = new();
    version.number = version_count++;
    version.enabled = enabled;
    version.broken = broken;
    version.rules = rules;
    version.start_cycle = cycle;
    version.end_cycle = -1;
    versions[tenant].push_back(version);
  endfunction

  // The latest version of the tenant is now certainly in effect.
  function automatic void settle(int tenant);
    int last;
    last = versions[tenant].size() - 1;
    for (int v = 0; v < last; v++) if (versions[tenant][v].end_cycle < 0) versions[tenant][v].end_cycle = cycle;

    // versions that ended before every pending key was accepted can go
    while (versions[tenant].size() > 1 && versions[tenant][0].end_cycle >= 0 &&
           versions[tenant][0].end_cycle < oldest_pending_cycle()) begin
      void'(versions[tenant].pop_front());
    end
  endfunction

  function automatic longint oldest_pending_cycle();
    longint oldest;
    oldest = cycle;
    for (int s = 0; s < SourceCount; s++)
    if (pending[s].size() != 0 && pending[s][0].accept_cycle < oldest) oldest = pending[s][0].accept_cycle;
    return oldest;
  endfunction

  function automatic tb_version current_version(int tenant);
    return versions[tenant][versions[tenant].size()-1];
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    for (int s = 0; s < SourceCount; s++) total += pending[s].size();
    return total;
  endfunction

  // Reset returns every tenant to disabled at once and clears the per-tenant counts, as it clears the
  // counters of the design.
  function automatic void reset_model();
    tb_rule_t none[$];
    for (int s = 0; s < SourceCount; s++) pending[s].delete();
    for (int t = 0; t < TenantCount; t++) begin
      accepted[t] = 0;
      for (int s = 0; s < 4; s++) status_count[t][s] = 0;
    end
    for (int t = 0; t < TenantCount; t++) begin
      versions[t].delete();
      open_version(t, 1'b0, none);
    end
    result_waiting = 1'b0;
    result_valid_since = -1;
  endfunction

  initial begin
    clear_statistics();
    reset_model();
  end

  // CHECK ONE RESULT
  function automatic void check_result(tb_result_t result);
    tb_pending_t head;
    tb_expect_t expect_value;
    bit matched;
    bit named_elsewhere;
    string tried;
    tb_version alive[$];
    if (result.reserved != 0) begin
      $error("result: reserved bits [63:59] are %0h", result.reserved);
      mismatches++;
    end
    if (result.rule_index >= (1 << RuleIndexBits)) begin
      $error("result: rule index %0d wider than %0d bits", result.rule_index, RuleIndexBits);
      mismatches++;
    end
    if (pending[result.source].size() == 0) begin
      $error("result: source %0d tag %0d tenant %0d %s with no key outstanding on that source", result.source,
             result.tag, result.tenant, result_string(result));
      mismatches++;
      return;
    end
    head = pending[result.source].pop_front();
    if (head.item.tag != result.tag || head.item.tenant != result.tenant) begin
      $error("result: source %0d expected tag %0d tenant %0d next (accepted cycle %0d), seen tag %0d tenant %0d",
             result.source, head.item.tag, head.item.tenant, head.accept_cycle, result.tag, result.tenant);
      mismatches++;
      return;
    end
    status_count[head.item.tenant][result.status]++;
    results++;

    // any version alive between acceptance and now
    matched = 1'b0;
    tried   = "";
    alive   = versions[head.item.tenant];
    foreach (alive[v]) begin
      tb_version version;
      version = alive[v];
      if (version.start_cycle > cycle) continue;
      if (version.end_cycle >= 0 && version.end_cycle < head.accept_cycle) continue;
      expect_value = reference_lookup(version, head.item.key);
      if (expect_equal(expect_value, result)) matched = 1'b1;
      tried = {tried, $sformatf(" [version %0d: %s]", version.number, expect_string(expect_value))};
    end
    if (!matched && result.status == StatusError && error_allowed) matched = 1'b1;
    if (!matched) begin
      named_elsewhere = 1'b0;
      if (result.status == StatusHit) begin
        named_elsewhere = 1'b1;
        foreach (alive[v])
        foreach (alive[v].rules[r]) if (alive[v].rules[r].rule_index == result.rule_index) named_elsewhere = 1'b0;
      end
      $error("result mismatch: source %0d tenant %0d tag %0d key %s accepted cycle %0d; expected%s; seen %s%s",
             result.source, head.item.tenant, head.item.tag, key_string(head.item.key), head.accept_cycle, tried,
             result_string(result), named_elsewhere ? " (a rule outside the tenant's rule list)" : "");
      mismatches++;
    end
  endfunction

  // MONITOR
  bit in_reset;
  assign in_reset = !rst_n || edges_since_reset < ResetSyncEdges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= 0;
      reset_model();
    end else begin
      if (edges_since_reset < 1000) edges_since_reset <= edges_since_reset + 1;
    end
  end

  // With a random start state the synchronized reset may show no falling edge, so the flops only take
  // their reset on the first clock edge. The in-reset checks start after that edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_reset && cycle == 0) begin
    end else if (in_reset) begin
      // no port may take or offer a transfer while the logic behind it is in reset
      if (|(key_tvalid & key_tready)) tb_lib::fail("key port: handshake while in reset");
      if (result_tvalid) tb_lib::fail("result port: TVALID while in reset");
      if (update_tvalid && update_tready) tb_lib::fail("update port: handshake while in reset");
      if (axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid)
        tb_lib::fail("AXI4-Lite: READY or VALID while in reset");
      if (irq) tb_lib::fail("irq asserted while in reset");
      if (key_xoff != '0) tb_lib::fail($sformatf("key_xoff %04h while in reset", key_xoff));
    end else begin
      // keys
      for (int s = 0; s < SourceCount; s++) begin
        if (key_tvalid[s] && key_tready[s]) begin
          tb_pending_t entry;
          entry.item = key_unpack(key_tdata[s]);
          entry.accept_cycle = cycle;
          pending[s].push_back(entry);
          accepted[entry.item.tenant]++;
        end
      end

      // results
      if (result_waiting && (!result_tvalid || result_tdata !== result_held))
        tb_lib::fail("result port: TVALID dropped or TDATA changed while stalled");
      if (result_tvalid && result_valid_since < 0) result_valid_since = cycle;
      if (result_tvalid && result_tready) begin
        tb_result_t result;
        result = result_unpack(result_tdata);
        if (pending[result.source].size() != 0 && pending[result.source][0].item.tag == result.tag) begin
          last_latency = result_valid_since - pending[result.source][0].accept_cycle;
          if (latency_count == 0 || last_latency < latency_min) latency_min = last_latency;
          if (last_latency > latency_max) latency_max = last_latency;
          latency_sum += last_latency;
          latency_count++;
        end
        check_result(result);
        result_valid_since = -1;
      end
      result_waiting = result_tvalid && !result_tready;
      result_held = result_tdata;
    end
  end

endmodule
