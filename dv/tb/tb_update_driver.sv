module tb_update_driver
  import pac_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    output logic                update_tvalid,
    input  logic                update_tready,
    output logic [BeatBits-1:0] update_tdata,
    output logic                update_tlast,
    output logic                update_tuser
);

  typedef struct {
    tb_beat_t data;
    bit       user;
    bit       last;
  } tb_port_beat_t;

  // SETTINGS
  int            gap_percent = 0;
  int            stall_limit = 20000;  // cycles a command may wait for its beats to be taken
  int unsigned   random_state = 32'h0BAD_BEEF;

  // STATE
  tb_port_beat_t queued                                                                      [$];
  bit            busy = 1'b0;
  longint        beats_sent = 0;
  longint        commands_sent = 0;
  int            resets = 0;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int seed);
    random_state = 32'(seed) * 32'h27D4_EB2D + 32'h3;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  initial begin
    update_tvalid = 1'b0;
    update_tdata  = '0;
    update_tlast  = 1'b0;
    update_tuser  = 1'b0;
  end

  // DRIVE
  // One process owns the port and assigns each signal once per edge. A reset drops the beats not yet
  // taken, so a command cut by it is never finished afterwards.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resets++;
      queued.delete();
      update_tvalid <= 1'b0;
    end else begin
      if (update_tvalid && update_tready) beats_sent++;
      if (!update_tvalid || update_tready) begin
        if (queued.size() != 0 && (gap_percent == 0 || (next_random() % 100) >= gap_percent)) begin
          tb_port_beat_t beat;
          beat = queued.pop_front();
          update_tdata  <= beat.data;
          update_tuser  <= beat.user;
          update_tlast  <= beat.last;
          update_tvalid <= 1'b1;
        end else begin
          update_tvalid <= 1'b0;
        end
      end
    end
  end

  // Beats with caller-chosen TUSER and TLAST per beat. ok is 0 when reset cut them or they were not
  // all taken within the stall limit.
  task automatic send_framed(input tb_beat_t beats[$], input bit user[$], input bit last[$], output bit ok);
    longint target;
    int resets_at_start;
    int waited;
    while (busy) @(posedge clk);
    busy = 1'b1;
    ok = 1'b1;
    resets_at_start = resets;
    target = beats_sent + longint'(beats.size());
    if (!rst_n) ok = 1'b0;
    else begin
      foreach (beats[k]) begin
        tb_port_beat_t beat;
        beat.data = beats[k];
        beat.user = user[k];
        beat.last = last[k];
        queued.push_back(beat);
      end
      waited = 0;
      while (beats_sent < target && resets == resets_at_start && waited <= stall_limit) begin
        @(posedge clk or negedge rst_n);
        waited++;
      end
      if (resets != resets_at_start || !rst_n) ok = 1'b0;
      else if (beats_sent < target) begin
        tb_lib::fail($sformatf("update port: %0d beats not taken within %0d cycles", target - beats_sent, stall_limit));
        ok = 1'b0;
      end
    end
    commands_sent++;
    busy = 1'b0;
  endtask

  // A well-formed command: TUSER on the first beat and TLAST on the last.
  task automatic send_command(input tb_beat_t beats[$], output bit ok);
    bit user[$];
    bit last[$];
    foreach (beats[k]) begin
      user.push_back(k == 0);
      last.push_back(k == beats.size() - 1);
    end
    send_framed(beats, user, last, ok);
  endtask

endmodule
