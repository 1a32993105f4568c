// Assertions on the round robin arbiter.
module pac_rr_arbiter_checker #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         grant_valid
);

  localparam int WaitWidth = $clog2(N) + 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // GRANT SHAPE
  a_grant_one_hot :
  assert property ($onehot0(grant))
  else $error("arbiter grant %b is not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("arbiter granted %b without request %b", grant, request);

  a_grant_valid :
  assert property (grant_valid == (|request) && grant_valid == (|grant))
  else $error("arbiter grant_valid %b for request %b", grant_valid, request);

  // FAIRNESS
  // A request held high is passed over by at most N-1 advancing grants.
  logic [N-1:0][WaitWidth-1:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!request[index] || grant[index]) begin
          passed_over[index] <= '0;
        end else if (advance && grant_valid) begin
          passed_over[index] <= passed_over[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_fair
    a_bounded_wait :
    assert property (passed_over[index] < WaitWidth'(N))
    else $error("arbiter passed over request %0d %0d times", index, passed_over[index]);
  end

endmodule

bind pac_rr_arbiter pac_rr_arbiter_checker #(.N(N)) u_checker (.*);
