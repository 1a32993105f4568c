// Two-entry register slice with a registered ready.
module pac_skid_buffer #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // STATE
  logic             head_valid_q;
  logic [WIDTH-1:0] head_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             ready_q;

  // HANDSHAKES
  logic             push;
  logic             pop;

  // Ready resets high and is gated by the reset, so the slice is closed in
  // reset and takes a transfer in the first cycle after it.
  assign in_ready = rst_n && ready_q;
  assign push = in_valid && in_ready;
  assign pop  = head_valid_q && out_ready;

  // NEXT STATE
  logic head_valid_next;
  logic spare_valid_next;
  logic head_load;
  logic head_from_spare;
  logic spare_load;

  always_comb begin
    head_valid_next  = head_valid_q;
    spare_valid_next = spare_valid_q;
    head_load        = 1'b0;
    head_from_spare  = 1'b0;
    spare_load       = 1'b0;

    // Ready is low while the spare entry is held, so no push meets it.
    if (pop && spare_valid_q) begin
      head_load        = 1'b1;
      head_from_spare  = 1'b1;
      spare_valid_next = 1'b0;
    end else if (pop) begin
      head_valid_next = push;
      head_load       = push;
    end else if (push && head_valid_q) begin
      spare_valid_next = 1'b1;
      spare_load       = 1'b1;
    end else if (push) begin
      head_valid_next = 1'b1;
      head_load       = 1'b1;
    end
  end

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b1;
    end else begin
      head_valid_q  <= head_valid_next;
      spare_valid_q <= spare_valid_next;
      ready_q       <= !spare_valid_next;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_data_q <= head_from_spare ? spare_data_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_data_q <= in_data;
    end
  end

  // OUTPUTS
  assign out_valid = head_valid_q;
  assign out_data  = head_data_q;

endmodule
