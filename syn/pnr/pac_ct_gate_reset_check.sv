// Checks that the control outputs of the synthesized tracker top are known from the release of reset on.
module pac_ct_gate_reset_check (
    input logic clk,
    input logic rst_n,
    input logic key_tready,
    input logic result_tvalid,
    input logic event_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid
);

  logic   reset_seen = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  // Outputs are sampled on the falling edge, away from the zero-delay updates
  // of the cells at the rising edge.
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked++;
      if ($isunknown({key_tready, result_tvalid, event_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid,
                      s_axil_arready, s_axil_rvalid})) begin
        unknown++;
        if (unknown <= 10) begin
          $error("gate reset check: unknown control output at %0t: key_tready %b result_tvalid %b event_tvalid %b awready %b wready %b bvalid %b arready %b rvalid %b",
                 $time, key_tready, result_tvalid, event_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid,
                 s_axil_arready, s_axil_rvalid);
        end
      end
    end
  end

  final begin
    if (checked == 0) begin
      $error("gate reset check: reset was never released, nothing checked");
    end
    $display("gate reset check: %0d cycles after reset checked, %0d with an unknown control output", checked,
             unknown);
  end

endmodule

bind tb_ct_top pac_ct_gate_reset_check u_gate_reset_check (.*);
