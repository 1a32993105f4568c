// Test plan cover points seen at the ports of the engine.
module tb_coverage
  import pac_tb_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [SourceCount-1:0]            key_tvalid,
    input logic [SourceCount-1:0]            key_tready,
    input logic [SourceCount-1:0][KeyBits-1:0] key_tdata,
    input logic [TenantCount-1:0]            key_xoff,
    input logic                              result_tvalid,
    input logic                              result_tready,
    input logic [ResultBits-1:0]             result_tdata,
    input logic                              update_tvalid,
    input logic                              update_tready,
    input logic                              update_tlast,
    input logic                              update_tuser,
    input logic                              s_axil_awvalid,
    input logic                              s_axil_awready,
    input logic                              s_axil_wvalid,
    input logic                              s_axil_wready,
    input logic                              s_axil_bvalid,
    input logic                              s_axil_bready,
    input logic                              s_axil_arvalid,
    input logic                              s_axil_arready,
    input logic                              s_axil_rvalid,
    input logic                              s_axil_rready
);

  localparam int KeyTenantLsb = KeyBits - 8;
  localparam int StatusLsb = 57;

  // RESULT STATUS
  logic       result_taken;
  logic [1:0] result_status;

  assign result_taken  = result_tvalid && result_tready;
  assign result_status = result_tdata[StatusLsb+:2];

  status_hit: cover property (@(posedge clk) result_taken && result_status == 2'(StatusHit));
  status_miss: cover property (@(posedge clk) result_taken && result_status == 2'(StatusMiss));
  status_disabled: cover property (@(posedge clk) result_taken && result_status == 2'(StatusDisabled));
  status_error: cover property (@(posedge clk) result_taken && result_status == 2'(StatusError));

  // FLOW-OFF
  logic [TenantCount-1:0] xoff_q;
  logic                   xoff_key_taken;

  always_ff @(posedge clk) xoff_q <= key_xoff;

  // A key taken from a tenant whose xoff was high in the cycle before, from the stop window or
  // from a sender that ignores xoff.
  always_comb begin
    xoff_key_taken = 1'b0;
    for (int s = 0; s < SourceCount; s++) begin
      if (key_tvalid[s] && key_tready[s] && xoff_q[key_tdata[s][KeyTenantLsb+:4]]) xoff_key_taken = 1'b1;
    end
  end

  xoff_raised: cover property (@(posedge clk) rst_n && (key_xoff & ~xoff_q) != '0);
  xoff_key_admitted: cover property (@(posedge clk) rst_n && xoff_key_taken);

  // RESET ON EACH PORT
  // Each point is a reset that arrives while its port has a transfer under way. A register access
  // is under way from its first handshake or offer until its response is taken.
  logic rst_q;
  logic in_command;
  logic write_open;
  logic read_open;
  logic key_busy_q;
  logic result_busy_q;
  logic update_busy_q;
  logic write_busy_q;
  logic read_busy_q;
  logic reset_edge;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    key_busy_q <= key_tvalid != '0;
    result_busy_q <= result_tvalid;
    update_busy_q <= update_tvalid || in_command;
    write_busy_q <= s_axil_awvalid || s_axil_wvalid || s_axil_bvalid || write_open;
    read_busy_q <= s_axil_arvalid || s_axil_rvalid || read_open;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_command <= 1'b0;
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (update_tvalid && update_tready) in_command <= !update_tlast;
      if (s_axil_bvalid && s_axil_bready) write_open <= 1'b0;
      else if ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready)) write_open <= 1'b1;
      if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
      else if (s_axil_arvalid && s_axil_arready) read_open <= 1'b1;
    end
  end

  assign reset_edge = rst_q && !rst_n;

  reset_key_port: cover property (@(posedge clk) reset_edge && key_busy_q);
  reset_result_port: cover property (@(posedge clk) reset_edge && result_busy_q);
  reset_update_port: cover property (@(posedge clk) reset_edge && update_busy_q);
  reset_axil_write: cover property (@(posedge clk) reset_edge && write_busy_q);
  reset_axil_read: cover property (@(posedge clk) reset_edge && read_busy_q);

endmodule

bind tb_top tb_coverage u_coverage (
    .clk           (clk),
    .rst_n         (rst_n),
    .key_tvalid    (key_tvalid),
    .key_tready    (key_tready),
    .key_tdata     (key_tdata),
    .key_xoff      (key_xoff),
    .result_tvalid (result_tvalid),
    .result_tready (result_tready),
    .result_tdata  (result_tdata),
    .update_tvalid (update_tvalid),
    .update_tready (update_tready),
    .update_tlast  (update_tlast),
    .update_tuser  (update_tuser),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);
