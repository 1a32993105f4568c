module tb_ct_key_source
  import pac_ct_tb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    output logic               key_tvalid,
    input  logic               key_tready,
    output logic [KeyBits-1:0] key_tdata
);

  // SETTINGS
  int          gap_percent = 0;
  bit          hold = 1'b0;  // present nothing new while set
  bit          fill_unused = 1'b1;  // random bits above the tag
  int unsigned random_state = 32'h1234_5678;

  // STATE
  ct_key_t     queue[$];
  ct_key_t     current;
  longint      presented = 0;
  longint      accepted = 0;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int seed);
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h1;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic void push(ct_key_t k);
    queue.push_back(k);
  endfunction

  function automatic int waiting();
    return queue.size() + (key_tvalid ? 1 : 0);
  endfunction

  initial begin
    key_tvalid = 1'b0;
    key_tdata  = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a key shown but not taken goes back to the queue
      if (key_tvalid) queue.push_front(current);
      key_tvalid <= 1'b0;
    end else begin
      if (key_tvalid && key_tready) accepted++;
      if (!key_tvalid || key_tready) begin
        if (!hold && queue.size() != 0 && (gap_percent == 0 || (next_random() % 100) >= gap_percent)) begin
          current = queue.pop_front();
          key_tdata <= key_pack(current, fill_unused ? next_random() : 32'h0);
          key_tvalid <= 1'b1;
          presented++;
        end else begin
          key_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
