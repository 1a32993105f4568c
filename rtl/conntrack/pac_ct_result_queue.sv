// Result queue in flops, first word through, in front of the result port.
module pac_ct_result_queue
  import pac_ct_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  push_valid,
    input  pac_ct_result_t                        push_result,
    output logic                                  result_tvalid,
    input  logic                                  result_tready,
    output logic           [ResultTdataWidth-1:0] result_tdata,
    output logic           [ ResultUsedWidth-1:0] used
);

  localparam int PointerWidth = $clog2(ResultQueueDepth);

  // STORAGE
  pac_ct_result_t [ResultQueueDepth-1:0] slot_result;
  logic           [    PointerWidth-1:0] head;
  logic           [    PointerWidth-1:0] tail;
  logic                                  pop;

  assign pop = result_tvalid && result_tready;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_result[tail] <= push_result;
    end
  end

  // POINTERS AND OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      used <= '0;
    end else begin
      if (push_valid) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      if (push_valid != pop) begin
        used <= push_valid ? used + 1'b1 : used - 1'b1;
      end
    end
  end

  // PORT
  // The reset also gates the valid, so that no result is offered in reset
  // whatever state the flops start in.
  assign result_tvalid = rst_n && (used != '0);

  always_comb begin
    result_tdata = '0;
    result_tdata[$bits(pac_ct_result_t)-1:0] = slot_result[head];
  end

endmodule
