module tb_key_source
  import pac_tb_rule_pkg::*;
  import pac_tb_pkg::*;
#(
    parameter int SOURCE = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   key_tvalid,
    input  logic                   key_tready,
    output logic [    KeyBits-1:0] key_tdata,
    input  logic [TenantCount-1:0] key_xoff
);

  // SETTINGS
  bit           honour_xoff = 1'b1;
  int           stop_window = StopWindow;  // cycles from a high key_xoff bit to the first cycle without starts
  int           gap_percent = 0;
  bit           hold_all = 1'b0;  // present nothing while set
  int unsigned  random_state = 32'h1234_5678 + SOURCE;

  // STATE
  tb_port_key_t upstream                                                      [TenantCount][$];
  int           next_tag = 0;
  int           last_tenant = TenantCount - 1;
  longint       presented = 0;
  longint       accepted = 0;
  int           queued = 0;  // keys in the upstream queues plus the one shown
  tb_port_key_t current;

  // key_xoff as the sender sees it, entry w-1 from cycle n-w when deciding the start of cycle n
  logic [TenantCount-1:0] xoff_history[8];

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int seed);
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'(SOURCE) * 32'h85EB_CA6B + 32'h1;
    if (random_state == 0) random_state = 32'h1;
  endfunction

  function automatic void push(int tenant, tb_key_t key);
    tb_port_key_t item;
    item.tenant = tenant;
    item.key = key;
    item.tag = 0;
    upstream[tenant].push_back(item);
    queued++;
  endfunction

  function automatic void clear();
    for (int t = 0; t < TenantCount; t++) begin
      queued -= upstream[t].size();
      upstream[t].delete();
    end
  endfunction

  // Round robin over tenants with queued keys. An honouring sender skips a tenant whose key_xoff bit
  // was high stop_window cycles before the cycle being started, and no earlier, so a window of one
  // cycle sends right up to the last cycle the rule allows.
  function automatic int pick_tenant();
    logic [TenantCount-1:0] stopped;
    int window;
    window  = stop_window < 1 ? 1 : (stop_window > 8 ? 8 : stop_window);
    stopped = xoff_history[window-1];
    for (int step = 1; step <= TenantCount; step++) begin
      int t;
      t = (last_tenant + step) % TenantCount;
      if (upstream[t].size() != 0 && (!honour_xoff || !stopped[t])) return t;
    end
    return -1;
  endfunction

  // DRIVE
  initial begin
    key_tvalid = 1'b0;
    key_tdata  = '0;
    foreach (xoff_history[w]) xoff_history[w] = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a key shown but not taken goes back to its queue
      if (key_tvalid) upstream[current.tenant].push_front(current);
      key_tvalid <= 1'b0;
      foreach (xoff_history[w]) xoff_history[w] = '0;
    end else begin
      bit free;
      for (int w = 7; w > 0; w--) xoff_history[w] = xoff_history[w-1];
      xoff_history[0] = key_xoff;
      free = !key_tvalid || key_tready;
      if (key_tvalid && key_tready) begin
        accepted++;
        queued--;
      end
      if (free) begin
        int tenant;
        tenant = -1;
        if (!hold_all && (gap_percent == 0 || (next_random() % 100) >= gap_percent)) tenant = pick_tenant();
        if (tenant >= 0) begin
          tb_port_key_t item;
          item = upstream[tenant].pop_front();
          item.tag = next_tag;
          current = item;
          next_tag = (next_tag + 1) % 65536;
          last_tenant = tenant;
          key_tdata  <= key_pack(item);
          key_tvalid <= 1'b1;
          presented++;
        end else begin
          key_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
