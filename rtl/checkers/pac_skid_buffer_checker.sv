// Assertions on the register slice, checked against a two-entry shadow queue.
module pac_skid_buffer_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             head_valid_q,
    input logic             spare_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW QUEUE
  logic             push;
  logic             pop;
  logic [      1:0] model_count;
  logic [WIDTH-1:0] model_first;
  logic [WIDTH-1:0] model_second;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      model_first <= (model_count == 2'd2) ? model_second : in_data;
      if (model_count == 2'd2) begin
        model_second <= in_data;
      end
    end else if (push && model_count == 2'd0) begin
      model_first <= in_data;
    end else if (push) begin
      model_second <= in_data;
    end
  end

  // READY IN RESET
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !in_ready)
  else $error("slice ready high in reset");

  // OCCUPANCY
  a_never_overflows :
  assert property (push |-> model_count < 2'd2 && !spare_valid_q)
  else $error("slice accepted while full");

  a_never_underflows :
  assert property (pop |-> model_count != 2'd0)
  else $error("slice popped while empty");

  a_count_matches :
  assert property (model_count == 2'(head_valid_q) + 2'(spare_valid_q))
  else
    $error(
        "slice holds %0d entries, shadow %0d", 2'(head_valid_q) + 2'(spare_valid_q), model_count
    );

  a_spare_behind_head :
  assert property (spare_valid_q |-> head_valid_q)
  else $error("slice spare entry without a head");

  a_ready_tracks_space :
  assert property ($past(rst_n) |-> in_ready == !spare_valid_q)
  else $error("slice ready out of step with its spare entry");

  // DATA
  a_data_in_order :
  assert property (out_valid |-> out_data == model_first)
  else $error("slice head %h, expected %h", out_data, model_first);

  a_output_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("slice dropped or changed a stalled output");

endmodule

bind pac_skid_buffer pac_skid_buffer_checker #(.WIDTH(WIDTH)) u_checker (.*);
