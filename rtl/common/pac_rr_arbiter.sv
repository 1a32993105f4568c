// Round robin arbiter with a one-hot combinational grant.
module pac_rr_arbiter #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic         grant_valid
);

  // PRIORITY MASK
  logic [N-1:0] after_last_q;  // indices above the last grant

  // GRANT
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & after_last_q;
  assign masked_grant   = masked_request & (~masked_request + N'(1));
  assign plain_grant    = request & (~request + N'(1));
  assign grant          = (|masked_request) ? masked_grant : plain_grant;
  assign grant_valid    = |request;

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (advance && grant_valid) begin
      after_last_q <= ~((grant << 1) - N'(1));
    end
  end

endmodule
