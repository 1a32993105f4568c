module tb_ct_stream_sink #(
    parameter int WIDTH = 32,
    parameter int SINK = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tvalid,
    output logic             tready,
    input  logic [WIDTH-1:0] tdata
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
    random_state = 32'(seed) * 32'h2545_F491 + 32'(SINK) * 32'h85EB_CA6B + 32'h7;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  initial tready = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (tvalid && tready) taken++;
      if (stall) tready <= 1'b0;
      else if (ready_percent >= 100) tready <= 1'b1;
      else tready <= (next_random() % 100) < ready_percent;
    end
  end

endmodule
