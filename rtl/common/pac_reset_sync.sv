// Reset synchronizer, asserted asynchronously and released on the second clock edge.
module pac_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  localparam int Stages = 2;

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_sync = stage_q[Stages-1];

endmodule
