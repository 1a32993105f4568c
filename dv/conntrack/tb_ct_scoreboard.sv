/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ct_scoreboard
  import pac_ct_tb_pkg::*;
#(
    parameter int ROWS_PER_WAY = 1024
) (
    input logic                  clk,
    input logic                  rst_n,
    input longint                cycle,
    input logic                  key_tvalid,
    input logic                  key_tready,
    input logic [   KeyBits-1:0] key_tdata,
    input logic                  result_tvalid,
    input logic                  result_tready,
    input logic [ResultBits-1:0] result_tdata,
    input logic                  event_tvalid,
    input logic                  event_tready,
    input logic [ EventBits-1:0] event_tdata,
    input logic                  axil_awready,
    input logic                  axil_wready,
    input logic                  axil_arready,
    input logic                  axil_bvalid,
    input logic                  axil_rvalid
);

  typedef struct {
    ct_key_t     key;
    longint      hs;
    longint      rv;
    logic [31:0] result;
    bit          done;
  } ct_flight_t;

  typedef struct {
    ct_event_t ev;
    longint    cycle;
  } ct_arrival_t;

  ct_model     model;
  ct_flight_t  flight[$];
  int          answered = 0;  // keys at the head of flight that have their result
  ct_arrival_t arrivals[$];

  // FIGURES
  longint      keys_taken = 0;
  longint      results = 0;
  longint      events = 0;
  longint      latency_min = 1 << 30;
  longint      latency_max = 0;
  longint      latency_sum = 0;
  longint      last_key_edge = -1;
  longint      last_result_edge = -1;
  longint      last_event_edge = -1;
  longint      key_ready_violations = 0;
  longint      first_full_entries = -1;  // connections in the model at the first FULL
  longint      first_full_cycle = -1;

  // results by tag for directed checks
  logic [31:0] seen_result[int];
  longint      seen_hs[int];
  longint      seen_rv[int];
  int          expect_word[int];  // status << 8 | state, checked on top of the model
  bit          enable_known = 1'b0;  // key_tready may be high

  bit          result_waiting = 1'b0;
  longint      result_first = 0;
  int          since_release = 0;

  initial model = new(ROWS_PER_WAY);

  function automatic int outstanding();
    return flight.size();
  endfunction

  function automatic void clear_flight();
    flight.delete();
    arrivals.delete();
    answered = 0;
    result_waiting = 1'b0;
  endfunction

  // RESET
  always @(negedge rst_n) begin
    clear_flight();
    model.reset();
    enable_known = 1'b0;
    since_release = 0;
    first_full_entries = -1;
    first_full_cycle = -1;
  end

  // Steps the model through the operations it can now order: an event once every key taken before its
  // arrival has its result, a key once its result window has passed.
  function automatic void process();
    forever begin
      if (arrivals.size() != 0 && (flight.size() == 0 || arrivals[0].cycle <= flight[0].hs)) begin
        ct_arrival_t a;
        a = arrivals.pop_front();
        void'(model.event_seen(a.ev, a.cycle, 1'b0));
      end else if (answered > 0 && cycle >= flight[0].rv + TickSlack) begin
        ct_flight_t f;
        int tag;
        f = flight.pop_front();
        answered--;
        tag = f.key.tag & 'hFFFF;
        void'(model.key_result(f.key, f.hs, f.rv, f.result, $sformatf("result %0d", results)));
        if (int'(f.result[7:5]) == StatusFull && first_full_entries < 0) begin
          first_full_entries = model.entries.size();
          first_full_cycle = f.hs;
        end
        if (expect_word.exists(tag)) begin
          ct_check(int'(f.result[7:5]) == expect_word[tag] >> 8 && int'(f.result[3:0]) == (expect_word[tag] & 'hFF),
                   $sformatf("tag %0d: expected %s %s by the specification's own example, seen %s", tag,
                             status_name(expect_word[tag] >> 8), state_name(expect_word[tag] & 'hFF),
                             result_text(f.result)));
          expect_word.delete(tag);
        end
      end else break;
    end
  endfunction

  // MONITORS
  always @(posedge clk) begin
    if (!rst_n) since_release = 0;
    else if (since_release < 1000) since_release++;
    model.clock(cycle);

    if (rst_n && since_release <= ResetSyncEdges) begin
      ct_check(!key_tready && !result_tvalid && !event_tvalid && !axil_awready && !axil_wready && !axil_arready &&
                   !axil_bvalid && !axil_rvalid, $sformatf(
               "cycle %0d: an output is high before the block leaves reset", cycle));
    end else if (!rst_n) begin
      if (key_tready || result_tvalid || event_tvalid || axil_bvalid || axil_rvalid)
        ct_fail($sformatf(
                "cycle %0d in reset: key_tready %b result_tvalid %b event_tvalid %b bvalid %b rvalid %b, all low expected",
                cycle, key_tready, result_tvalid, event_tvalid, axil_bvalid, axil_rvalid));
    end

    if (rst_n && since_release > ResetSyncEdges) begin
      if (key_tready && !enable_known) begin
        key_ready_violations++;
        if (key_ready_violations <= 3)
          ct_fail($sformatf("cycle %0d: key_tready high while ENABLE is 0 or the clear runs", cycle));
      end

      // keys
      if (key_tvalid && key_tready) begin
        ct_flight_t f;
        f.key = key_unpack(key_tdata);
        f.hs = cycle;
        f.rv = -1;
        f.result = '0;
        f.done = 1'b0;
        flight.push_back(f);
        keys_taken++;
        last_key_edge = cycle;
      end

      // results
      if (result_tvalid) begin
        if (!result_waiting) begin
          result_waiting = 1'b1;
          result_first = cycle;
        end
        if (result_tready) begin
          result_waiting = 1'b0;
          if (answered >= flight.size()) begin
            ct_fail($sformatf("cycle %0d: result %s without a key", cycle, result_text(result_tdata)));
          end else begin
            int tag;
            flight[answered].rv = result_first;
            flight[answered].result = result_tdata;
            flight[answered].done = 1'b1;
            tag = flight[answered].key.tag & 'hFFFF;
            seen_result[tag] = result_tdata;
            seen_hs[tag] = flight[answered].hs;
            seen_rv[tag] = result_first;
            if (result_first - flight[answered].hs < latency_min) latency_min = result_first - flight[answered].hs;
            if (result_first - flight[answered].hs > latency_max) latency_max = result_first - flight[answered].hs;
            latency_sum += result_first - flight[answered].hs;
            answered++;
            results++;
            last_result_edge = cycle;
          end
        end
      end

      // events
      if (event_tvalid && event_tready) begin
        arrivals.push_back('{event_unpack(event_tdata), cycle});
        events++;
        last_event_edge = cycle;
      end
      process();
    end
  end

  // STREAM PROTOCOL
  logic                  result_held;
  logic [ResultBits-1:0] result_data_held;
  logic                  event_held;
  logic [ EventBits-1:0] event_data_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_held <= 1'b0;
      event_held  <= 1'b0;
    end else begin
      if (result_held && (!result_tvalid || result_tdata !== result_data_held))
        ct_fail($sformatf("cycle %0d: result_tvalid dropped or result_tdata changed before result_tready", cycle));
      if (event_held && (!event_tvalid || event_tdata !== event_data_held))
        ct_fail($sformatf("cycle %0d: event_tvalid dropped or event_tdata changed before event_tready", cycle));
      if (result_tvalid && $isunknown(result_tdata)) ct_fail($sformatf("cycle %0d: result_tdata has X", cycle));
      if (event_tvalid && $isunknown(event_tdata)) ct_fail($sformatf("cycle %0d: event_tdata has X", cycle));
      result_held <= result_tvalid && !result_tready;
      result_data_held <= result_tdata;
      event_held <= event_tvalid && !event_tready;
      event_data_held <= event_tdata;
    end
  end

endmodule
