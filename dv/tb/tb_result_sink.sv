module tb_result_sink
  import pac_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  result_tvalid,
    output logic                  result_tready,
    input  logic [ResultBits-1:0] result_tdata
);

  // SETTINGS
  int          ready_percent = 100;
  bit          stall = 1'b0;  // hold tready low while set
  int unsigned random_state = 32'hCAFE_F00D;

  longint      taken = 0;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int seed);
    random_state = 32'(seed) * 32'h2545_F491 + 32'h7;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  initial result_tready = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_tready <= 1'b0;
    end else begin
      if (result_tvalid && result_tready) taken++;
      if (stall) result_tready <= 1'b0;
      else if (ready_percent >= 100) result_tready <= 1'b1;
      else result_tready <= (next_random() % 100) < ready_percent;
    end
  end

endmodule
