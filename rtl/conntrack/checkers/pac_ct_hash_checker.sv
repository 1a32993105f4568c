// Assertions on the Toeplitz hash, checked against a bit-serial reference.
module pac_ct_hash_checker
  import pac_ct_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input pac_ct_ckey_t                    in_ckey,
    input logic         [HashKeyWidth-1:0] in_secret,
    input logic                            out_valid,
    input logic         [   HashWidth-1:0] out_hash
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE
  // Walks the key from its most significant bit and XORs the secret window
  // that starts at the same bit index.
  function automatic logic [HashWidth-1:0] reference_hash(logic [CkeyWidth-1:0] data,
                                                          logic [HashKeyWidth-1:0] secret);
    logic [HashWidth-1:0] hash;
    logic [HashWidth-1:0] window;
    hash = '0;
    for (int index = 0; index < CkeyWidth; index++) begin
      for (int bit_index = 0; bit_index < HashWidth; bit_index++) begin
        window[HashWidth-1-bit_index] = secret[HashKeyWidth-1-index-bit_index];
      end
      if (data[CkeyWidth-1-index]) begin
        hash = hash ^ window;
      end
    end
    return hash;
  endfunction

  logic [HashWidth-1:0] expected_hash;

  assign expected_hash = reference_hash(
      CkeyWidth'($past(in_ckey, HashLatency)), $past(in_secret, HashLatency)
  );

  // VALID IN RESET
  a_out_valid_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !out_valid)
  else $error("hash valid in reset");

  // LATENCY
  a_latency :
  assert property (in_valid |-> ##HashLatency out_valid)
  else $error("hash input not answered after %0d cycles", HashLatency);

  a_no_spurious_output :
  assert property (out_valid |-> $past(in_valid, HashLatency))
  else $error("hash output without an input %0d cycles before", HashLatency);

  // VALUE
  a_hash_matches :
  assert property (out_valid |-> out_hash == expected_hash)
  else $error("hash %h, expected %h", out_hash, expected_hash);

  a_output_known :
  assert property (out_valid |-> !$isunknown(out_hash))
  else $error("hash output unknown");

endmodule

bind pac_ct_hash pac_ct_hash_checker u_checker (.*);
