// Checks that the control outputs of the synthesized top are known from the release of reset on.
module pac_gate_reset_check (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] key_tready,
    input logic [15:0] key_xoff,
    input logic        result_tvalid,
    input logic        update_tready,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        irq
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
      if ($isunknown({key_tready, key_xoff, result_tvalid, update_tready, s_axil_awready, s_axil_wready,
                      s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq})) begin
        unknown++;
        if (unknown <= 10) begin
          $error("gate reset check: unknown control output at %0t: key_tready %b key_xoff %b result_tvalid %b update_tready %b awready %b wready %b bvalid %b arready %b rvalid %b irq %b",
                 $time, key_tready, key_xoff, result_tvalid, update_tready, s_axil_awready, s_axil_wready,
                 s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq);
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

bind tb_top pac_gate_reset_check u_gate_reset_check (.*);
