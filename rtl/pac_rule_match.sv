// One rule comparator, field compares in the first cycle and the match in the second.
module pac_rule_match
  import pac_pkg::*;
(
    input  logic      clk,
    input  logic      terms_enable,  // capture the field compares of this cycle
    input  pac_rule_t rule,
    input  pac_key_t  key,
    output logic      rule_match     // for the rule and key of the previous cycle
);

  localparam int GroupWidth = 8;
  localparam int Groups = AddrWidth / GroupWidth;

  typedef struct packed {
    logic [Groups-1:0] src_miss;
    logic [Groups-1:0] dst_miss;
    logic              src_port_lo_ok;
    logic              src_port_hi_ok;
    logic              dst_port_lo_ok;
    logic              dst_port_hi_ok;
    logic              proto_ok;
    logic              owner_ok;
  } terms_t;

  // PREFIX MASKS
  // Address bit i takes part when the length reaches AddrWidth - i, so lengths
  // from AddrWidth up to the top of the field all compare every bit.
  logic [AddrWidth-1:0] src_mask;
  logic [AddrWidth-1:0] dst_mask;

  always_comb begin
    for (int i = 0; i < AddrWidth; i++) begin
      src_mask[i] = {1'b0, rule.src_len} >= (PrefixWidth + 1)'(AddrWidth - i);
      dst_mask[i] = {1'b0, rule.dst_len} >= (PrefixWidth + 1)'(AddrWidth - i);
    end
  end

  // FIELD COMPARES
  logic   [AddrWidth-1:0] src_differ;
  logic   [AddrWidth-1:0] dst_differ;
  terms_t                 terms;

  assign src_differ = (rule.src_addr ^ key.src_addr) & src_mask;
  assign dst_differ = (rule.dst_addr ^ key.dst_addr) & dst_mask;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      terms.src_miss[g] = |src_differ[g*GroupWidth+:GroupWidth];
      terms.dst_miss[g] = |dst_differ[g*GroupWidth+:GroupWidth];
    end
    terms.src_port_lo_ok = rule.src_port_lo <= key.src_port;
    terms.src_port_hi_ok = key.src_port <= rule.src_port_hi;
    terms.dst_port_lo_ok = rule.dst_port_lo <= key.dst_port;
    terms.dst_port_hi_ok = key.dst_port <= rule.dst_port_hi;
    terms.proto_ok = rule.proto_any || (rule.proto == key.proto);
    terms.owner_ok = rule.valid && (rule.tenant == key.tenant);
  end

  // TERMS REGISTER
  terms_t terms_q;

  always_ff @(posedge clk) begin
    if (terms_enable) begin
      terms_q <= terms;
    end
  end

  // MATCH
  assign rule_match = !(|terms_q.src_miss)
      && !(|terms_q.dst_miss)
      && terms_q.src_port_lo_ok
      && terms_q.src_port_hi_ok
      && terms_q.dst_port_lo_ok
      && terms_q.dst_port_hi_ok
      && terms_q.proto_ok
      && terms_q.owner_ok;

  // Fields that a comparator never looks at
  logic unused_fields;
`ifdef PAC_V6
  assign unused_fields = ^{rule.rule_priority, rule.rule_index, rule.action, key.tag};
`else
  assign unused_fields = ^{rule.pad, rule.rule_priority, rule.rule_index, rule.action, key.tag};
`endif

endmodule
