// Assertion and release timing of pac_reset_sync.
module front_reset_sync_case #(
    parameter int TRIALS = 50,
    parameter int STREAM = 0
) (
    input  logic clk,
    output logic done,
    output int   failures
);

  localparam int ReleaseEdges = 2;
  localparam int HeldCycles = 3;

  logic rst_n;
  logic rst_n_sync;

  pac_reset_sync u_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  task automatic expect_sync(logic value, string when);
    if (rst_n_sync !== value) begin
      failures++;
      $error("reset_sync: rst_n_sync %b %s, expected %b", rst_n_sync, when, value);
    end
  endtask

  // Inputs change a few time units after a rising edge, away from both edges.
  task automatic after_edge();
    @(posedge clk);
    case ($urandom_range(
        2
    ))
      0: #1;
      1: #2;
      default: #3;
    endcase
  endtask

  initial begin
    int seed;
    done = 1'b0;
    failures = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed * 977 + STREAM);

    rst_n = 1'b0;
    after_edge();
    expect_sync(1'b0, "in reset");

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Release after exactly two rising edges
      after_edge();
      rst_n = 1'b1;
      for (int edge_count = 1; edge_count <= ReleaseEdges; edge_count++) begin
        #1;
        expect_sync(1'b0, $sformatf("before rising edge %0d after release", edge_count));
        @(posedge clk);
      end
      #1;
      expect_sync(1'b1, "after the second rising edge");
      for (int cycle = 0; cycle < HeldCycles + int'($urandom_range(3)); cycle++) begin
        after_edge();
        expect_sync(1'b1, "while out of reset");
      end

      // Assertion takes effect without a clock edge, even for a short pulse
      after_edge();
      rst_n = 1'b0;
      #1;
      expect_sync(1'b0, "one time unit after assertion");
      if ($urandom_range(1) != 0) begin
        rst_n = 1'b1;
        #1;
        expect_sync(1'b0, "after a short reset pulse");
        rst_n = 1'b0;
      end
    end

    $display("reset_sync: %0d release and assertion trials", TRIALS);
    done = 1'b1;
  end

endmodule
