// Toeplitz hash of a canonical key under a secret key, in two stages.
module pac_ct_hash
  import pac_ct_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  pac_ct_ckey_t                    in_ckey,
    input  logic         [HashKeyWidth-1:0] in_secret,
    output logic                            out_valid,
    output logic         [   HashWidth-1:0] out_hash
);

  // Stage one sums the key windows of each group of key bits, stage two the
  // group sums. Sixteen bits per group keeps the two XOR trees near equal depth
  // in V6 (19 groups) and leaves stage one the shallower in V4 (7 groups).
  localparam int GroupBits = 16;
  localparam int Groups = (CkeyWidth + GroupBits - 1) / GroupBits;
  localparam int UnusedSecretBits = HashKeyWidth - HashKeyBits;

  // KEY BITS, MOST SIGNIFICANT FIRST
  logic [CkeyWidth-1:0] data;

  assign data = in_ckey;

  // STAGE ONE
  logic [Groups-1:0][HashWidth-1:0] group_sum;
  logic [Groups-1:0][HashWidth-1:0] group_sum_q;
  logic                             group_valid_q;

  always_comb begin
    group_sum = '0;
    for (int position = 0; position < CkeyWidth; position++) begin
      group_sum[position/GroupBits] ^= {HashWidth{data[CkeyWidth-1-position]}}
          & in_secret[HashKeyWidth-1-position-:HashWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_sum_q <= group_sum;
    end
  end

  // STAGE TWO
  logic [HashWidth-1:0] hash;
  logic [HashWidth-1:0] hash_q;
  logic                 hash_valid_q;

  always_comb begin
    hash = '0;
    for (int group = 0; group < Groups; group++) begin
      hash ^= group_sum_q[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_q <= 1'b0;
    end else begin
      hash_valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      hash_q <= hash;
    end
  end

  // The valid is gated by the reset, so that it is low from the first edge in
  // reset even when the register starts at a random value.
  assign out_valid = rst_n && hash_valid_q;
  assign out_hash  = hash_q;

  // The windows end at key bit CkeyWidth + 30, so the last bits of the last
  // secret word are never read.
  logic [UnusedSecretBits-1:0] unused_secret_bits;

  assign unused_secret_bits = in_secret[UnusedSecretBits-1:0];

endmodule
