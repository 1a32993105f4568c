// Unit testbench of the register block against a register map model.
module tb_regs;
  import pac_pkg::*;

  parameter int BUCKET_ROWS = 512;
  parameter int INDEX_DEPTH = 8192;

  localparam int WatchdogCycles = 2000000;
  localparam int ErrorLimit = 20;
  localparam int RandomWrites = 6000;
  localparam int AddressSpace = 4096;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam int TenantBase = 'h100;
  localparam int CounterBase = 'h800;
  localparam int Stride = 'h40;
  localparam logic [63:0] CountWrap = 64'h0000_FFFF_FFFF_FFFF;

  // Buffer rules of the specification
  localparam int BufferLimitMin = 4;
  localparam int BufferLimitMax = 28;
  localparam int BufferReserveMin = 4;
  localparam int BufferReserveTotal = 128 - 12;  // key buffer entries less the headroom
  localparam int BufferRaiseMargin = 4;
  localparam int BufferHeadroomEntries = 12;
  localparam int ResetLimit = 24;
  localparam int ResetReserve = 4;
  localparam int ResetXoffLevel = 3;
  localparam int IdleSharedFree = BufferReserveTotal - Tenants * ResetReserve;

  // CLOCK
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic            [     AxilAddrWidth-1:0]      s_axil_awaddr;
  logic                                          s_axil_awvalid;
  logic                                          s_axil_awready;
  logic            [     AxilDataWidth-1:0]      s_axil_wdata;
  logic            [   AxilDataWidth/8-1:0]      s_axil_wstrb;
  logic                                          s_axil_wvalid;
  logic                                          s_axil_wready;
  logic            [                   1:0]      s_axil_bresp;
  logic                                          s_axil_bvalid;
  logic                                          s_axil_bready;
  logic            [     AxilAddrWidth-1:0]      s_axil_araddr;
  logic                                          s_axil_arvalid;
  logic                                          s_axil_arready;
  logic            [     AxilDataWidth-1:0]      s_axil_rdata;
  logic            [                   1:0]      s_axil_rresp;
  logic                                          s_axil_rvalid;
  logic                                          s_axil_rready;
  logic                                          irq;
  pac_tenant_cfg_t [           Tenants-1:0]      regs_tenant_cfg;
  pac_epoch_cfg_t  [           Tenants-1:0][1:0] regs_epoch_cfg;
  logic            [           Tenants-1:0]      regs_active_epoch;
  logic            [          GapWidth-1:0]      regs_update_gap;
  logic            [           Tenants-1:0]      sched_regs_fence_pending;
  logic            [           Tenants-1:0]      sched_regs_flip_pending;
  logic            [           Tenants-1:0]      sched_regs_fence_done;
  logic            [           Tenants-1:0]      sched_regs_flip_done;
  logic            [           Tenants-1:0]      kb_regs_empty;
  logic            [       BudgetWidth-1:0]      kb_regs_shared_free;
  logic            [       BudgetWidth-1:0]      kb_regs_headroom_held;
  logic            [       BudgetWidth-1:0]      regs_kb_reserve_sum;
  logic            [           Tenants-1:0]      key_xoff;
  pac_pass_kind_e                                sched_grant_kind_sc0;
  logic            [       TenantWidth-1:0]      sched_grant_tenant_sc0;
  logic                                          sched_upd_slot_grant_sc0;
  logic            [       TenantWidth-1:0]      upd_sched_slot_tenant;
  logic            [           Tenants-1:0]      ig_regs_stall;
  pac_complete_t                                 bm_complete_rb0;
  logic            [           ErrBits-1:0]      upd_regs_error;
  logic            [       TenantWidth-1:0]      regs_counters_tenant_rd1;
  logic            [$clog2(CountKinds)-1:0]      regs_counters_kind_rd1;
  logic                                          regs_counters_high_rd1;
  logic                                          regs_counters_capture_rd1;
  logic            [     AxilDataWidth-1:0]      counters_regs_data_rd1;

  pac_regs #(
      .BUCKET_ROWS(BUCKET_ROWS),
      .INDEX_DEPTH(INDEX_DEPTH)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .irq                      (irq),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .regs_kb_reserve_sum      (regs_kb_reserve_sum),
      .regs_epoch_cfg           (regs_epoch_cfg),
      .regs_active_epoch        (regs_active_epoch),
      .regs_update_gap          (regs_update_gap),
      .sched_regs_fence_pending (sched_regs_fence_pending),
      .sched_regs_flip_pending  (sched_regs_flip_pending),
      .sched_regs_fence_done    (sched_regs_fence_done),
      .sched_regs_flip_done     (sched_regs_flip_done),
      .kb_regs_empty            (kb_regs_empty),
      .kb_regs_shared_free      (kb_regs_shared_free),
      .kb_regs_headroom_held    (kb_regs_headroom_held),
      .key_xoff                 (key_xoff),
      .bm_complete_rb0          (bm_complete_rb0),
      .upd_regs_error           (upd_regs_error),
      .regs_counters_tenant_rd1 (regs_counters_tenant_rd1),
      .regs_counters_kind_rd1   (regs_counters_kind_rd1),
      .regs_counters_high_rd1   (regs_counters_high_rd1),
      .regs_counters_capture_rd1(regs_counters_capture_rd1),
      .counters_regs_data_rd1   (counters_regs_data_rd1)
  );

  pac_counters u_counters (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sched_grant_kind_sc0     (sched_grant_kind_sc0),
      .sched_grant_tenant_sc0   (sched_grant_tenant_sc0),
      .sched_upd_slot_grant_sc0 (sched_upd_slot_grant_sc0),
      .upd_sched_slot_tenant    (upd_sched_slot_tenant),
      .ig_regs_stall            (ig_regs_stall),
      .bm_complete_rb0          (bm_complete_rb0),
      .regs_counters_tenant_rd1 (regs_counters_tenant_rd1),
      .regs_counters_kind_rd1   (regs_counters_kind_rd1),
      .regs_counters_high_rd1   (regs_counters_high_rd1),
      .regs_counters_capture_rd1(regs_counters_capture_rd1),
      .counters_regs_data_rd1   (counters_regs_data_rd1)
  );

  // MODEL OF THE REGISTER MAP
  int unsigned m_update_gap;
  int unsigned m_irq_enable;
  int unsigned m_err_status;
  longint unsigned m_update_errors;
  longint unsigned m_lookup_errors;
  bit m_enable[Tenants];
  int unsigned m_weight[Tenants];
  int unsigned m_limit[Tenants];
  int unsigned m_reserve[Tenants];
  int unsigned m_xoff_level[Tenants];
  bit m_valid[Tenants][2];
  int unsigned m_width[Tenants][2];
  int unsigned m_base[Tenants][2];
  int unsigned m_position[Tenants][2][SelectBits];
  bit m_active[Tenants];
  int unsigned m_fence_done[Tenants];
  int unsigned m_flip_done[Tenants];
  longint unsigned m_count[Tenants][CountKinds];
  int unsigned m_shadow;

  // PRESETS FORCED INTO THE COUNTERS
  logic [Tenants-1:0][CountKinds-1:0][CounterWidth-1:0] count_preset;
  logic [31:0] update_error_preset;
  logic [31:0] lookup_error_preset;

  // KNOBS AND STATISTICS
  bit events_on;
  bit events_driving;  // random source owns the event inputs
  int unsigned ready_percent;
  int unsigned cycle;
  int unsigned errors;
  int unsigned writes_done;
  int unsigned writes_refused;
  int unsigned reads_done;
  int unsigned resets;

  // Kinds of writable register, for the statistics
  typedef enum int {
    KindGap,
    KindErrStatus,
    KindIrqEnable,
    KindConfig,
    KindBuffer,
    KindRegion,
    KindSelect,
    KindOther,
    Kinds
  } kind_e;

  int unsigned writes_taken[Kinds];
  int unsigned raises_at_margin;  // taken with exactly the margin left

  // BUFFER write rules, each refusal counted when the rule fails and when it fails alone
  typedef enum int {
    RuleLimitLow,
    RuleLimitHigh,
    RuleReserveLow,
    RuleReserveAboveLimit,
    RuleXoffNotBelow,
    RuleReserveSum,
    RuleReserveBusy,
    RuleRaiseShort,
    BufferRules
  } buffer_rule_e;

  int unsigned rule_hits[BufferRules];
  int unsigned rule_sole[BufferRules];

  function automatic kind_e register_kind(int address);
    int offset;
    if (address == 'h004) return KindGap;
    if (address == 'h008) return KindErrStatus;
    if (address == 'h00C) return KindIrqEnable;
    if (address < TenantBase || address >= TenantBase + Tenants * Stride) return KindOther;
    offset = (address - TenantBase) % Stride;
    if (offset == 'h00) return KindConfig;
    if (offset == 'h04) return KindBuffer;
    if (offset == 'h10 || offset == 'h24) return KindRegion;
    return KindSelect;
  endfunction

  // FUNCTIONS
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic report_error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED tb_regs: %0d errors", errors);
  endtask

  task automatic model_reset();
    m_update_gap = 8;
    m_irq_enable = 0;
    m_err_status = 0;
    m_update_errors = 0;
    m_lookup_errors = 0;
    m_shadow = 0;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      m_enable[tenant] = 1'b0;
      m_weight[tenant] = 1;
      m_limit[tenant] = ResetLimit;
      m_reserve[tenant] = ResetReserve;
      m_xoff_level[tenant] = ResetXoffLevel;
      m_active[tenant] = 1'b0;
      m_fence_done[tenant] = 0;
      m_flip_done[tenant] = 0;
      for (int epoch = 0; epoch < 2; epoch++) begin
        m_valid[tenant][epoch] = 1'b0;
        m_width[tenant][epoch] = 0;
        m_base[tenant][epoch]  = 0;
        for (int position = 0; position < SelectBits; position++) begin
          m_position[tenant][epoch][position] = 0;
        end
      end
      for (int kind = 0; kind < CountKinds; kind++) m_count[tenant][kind] = 0;
    end
  endtask

  function automatic bit regions_meet(int unsigned base_a, int unsigned width_a,
                                      int unsigned base_b, int unsigned width_b);
    longint unsigned end_a;
    longint unsigned end_b;
    end_a = longint'(base_a) + (longint'(1) << width_a);
    end_b = longint'(base_b) + (longint'(1) << width_b);
    return longint'(base_a) < end_b && longint'(base_b) < end_a;
  endfunction

  // Expected response of a write, applied to the model when accepted.
  // Largest RESERVE raise the register block may take now
  function automatic int raise_room();
    return int'(kb_regs_shared_free) - int'(kb_regs_headroom_held) - BufferRaiseMargin;
  endfunction

  function automatic logic [1:0] model_write(int address, logic [31:0] data, logic [3:0] strobe);
    int          tenant;
    int          offset;
    int          epoch;
    int          word;
    int unsigned limit;
    int unsigned reserve;
    int unsigned level;
    int unsigned total;
    bit          broken       [BufferRules];
    int          broken_count;
    int unsigned base;
    int unsigned width;

    if (strobe != 4'hF || address % 4 != 0) return Slverr;
    if (address < Stride) begin
      case (address)
        'h004: begin
          if (data[6:0] < 2 || data[6:0] > 64) return Slverr;
          m_update_gap = int'(data[6:0]);
        end
        'h008:   m_err_status = m_err_status & ~int'(data[6:0]);
        'h00C:   m_irq_enable = int'(data[6:0]);
        default: return Slverr;
      endcase
      return Okay;
    end
    if (address < TenantBase || address >= TenantBase + Tenants * Stride) return Slverr;

    tenant = (address - TenantBase) / Stride;
    offset = (address - TenantBase) % Stride;
    case (offset)
      'h00: begin
        if (data[15:8] == 0) return Slverr;
        if (data[0] && !m_valid[tenant][m_active[tenant]]) return Slverr;
        m_enable[tenant] = data[0];
        m_weight[tenant] = int'(data[15:8]);
        return Okay;
      end
      'h04: begin
        limit   = int'(data[7:0]);
        reserve = int'(data[15:8]);
        level   = int'(data[23:16]);
        total   = reserve;
        for (int other = 0; other < Tenants; other++) begin
          if (other != tenant) total += m_reserve[other];
        end
        broken[RuleLimitLow] = limit < BufferLimitMin;
        broken[RuleLimitHigh] = limit > BufferLimitMax;
        broken[RuleReserveLow] = reserve < BufferReserveMin;
        broken[RuleReserveAboveLimit] = reserve > limit;
        broken[RuleXoffNotBelow] = !(level < limit && level < reserve);
        broken[RuleReserveSum] = total > BufferReserveTotal;
        broken[RuleReserveBusy] = reserve != m_reserve[tenant] && !kb_regs_empty[tenant];
        broken[RuleRaiseShort] = reserve > m_reserve[tenant]
            && int'(reserve) - int'(m_reserve[tenant]) > raise_room();
        broken_count = 0;
        foreach (broken[rule]) broken_count += int'(broken[rule]);
        if (broken_count != 0) begin
          foreach (broken[rule]) begin
            if (broken[rule]) begin
              rule_hits[rule]++;
              if (broken_count == 1) rule_sole[rule]++;
            end
          end
          return Slverr;
        end
        if (reserve > m_reserve[tenant]
            && int'(reserve) - int'(m_reserve[tenant]) == raise_room())
            begin
          raises_at_margin++;
        end
        m_limit[tenant] = limit;
        m_reserve[tenant] = reserve;
        m_xoff_level[tenant] = level;
        return Okay;
      end
      default: ;
    endcase
    if (offset < 'h10 || offset >= 'h38) return Slverr;

    epoch = (offset - 'h10) / 'h14;
    word  = ((offset - 'h10) % 'h14) / 4;
    if (epoch == int'(m_active[tenant]) && (m_enable[tenant] || !kb_regs_empty[tenant])) begin
      return Slverr;
    end
    if (epoch != int'(m_active[tenant]) && sched_regs_flip_pending[tenant]) return Slverr;
    if (word == 0) begin
      base  = int'(data[15:0]);
      width = int'(data[20:16]);
      if (data[31]) begin
        if (width < 10 || width > 16) return Slverr;
        if (base % (1 << width) != 0) return Slverr;
        if (base + (1 << width) > INDEX_DEPTH) return Slverr;
        for (int other = 0; other < Tenants; other++) begin
          for (int other_epoch = 0; other_epoch < 2; other_epoch++) begin
            if ((other != tenant || other_epoch != epoch) && m_valid[other][other_epoch]
                && regions_meet(
                    base, width, m_base[other][other_epoch], m_width[other][other_epoch]
                )) begin
              return Slverr;
            end
          end
        end
      end
      m_valid[tenant][epoch] = data[31];
      m_width[tenant][epoch] = width;
      m_base[tenant][epoch]  = base;
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        if (!IsV6 && data[lane*8+6+:2] != 0) return Slverr;
      end
      for (int lane = 0; lane < 4; lane++) begin
        m_position[tenant][epoch][(word-1)*4+lane] = IsV6 ? int'(data[lane*8+:8])
            : int'(data[lane*8+:6]);
      end
    end
    return Okay;
  endfunction

  // Expected data and response of a read; a counter LO read loads the shadow.
  task automatic model_read(int address, output logic [31:0] data, output logic [1:0] resp);
    int tenant;
    int offset;
    int epoch;
    int word;
    int kind;
    data = '0;
    resp = Okay;
    if (address % 4 != 0) begin
      resp = Slverr;
    end else if (address < Stride) begin
      case (address)
        'h000:   data = IsV6 ? 32'h0106AC1D : 32'h0104AC1D;
        'h004:   data = m_update_gap;
        'h008:   data = m_err_status;
        'h00C:   data = m_irq_enable;
        'h010:   data = m_update_errors[31:0];
        'h014:   data = m_lookup_errors[31:0];
        'h018:   data = 32'(sched_regs_fence_pending);
        'h01C:   data = 32'(sched_regs_flip_pending);
        'h020:   for (int t = 0; t < Tenants; t++) data[t] = m_active[t];
        'h024:   data = 32'(key_xoff);
        'h028:   data = BUCKET_ROWS;
        'h02C:   data = INDEX_DEPTH;
        default: resp = Slverr;
      endcase
    end else if (address >= TenantBase && address < TenantBase + Tenants * Stride) begin
      tenant = (address - TenantBase) / Stride;
      offset = (address - TenantBase) % Stride;
      if (offset == 'h00) begin
        data = (m_weight[tenant] << 8) | 32'(m_enable[tenant]);
      end else if (offset == 'h04) begin
        data = (m_xoff_level[tenant] << 16) | (m_reserve[tenant] << 8) | m_limit[tenant];
      end else if (offset == 'h08) begin
        data = {
          29'b0, m_active[tenant], sched_regs_flip_pending[tenant], sched_regs_fence_pending[tenant]
        };
      end else if (offset == 'h0C) begin
        data = {m_flip_done[tenant][15:0], m_fence_done[tenant][15:0]};
      end else if (offset >= 'h10 && offset < 'h38) begin
        epoch = (offset - 'h10) / 'h14;
        word  = ((offset - 'h10) % 'h14) / 4;
        if (word == 0) begin
          data = {
            m_valid[tenant][epoch], 10'b0, 5'(m_width[tenant][epoch]), 16'(m_base[tenant][epoch])
          };
        end else begin
          for (int lane = 0; lane < 4; lane++) begin
            data[lane*8+:8] = 8'(m_position[tenant][epoch][(word-1)*4+lane]);
          end
        end
      end else begin
        resp = Slverr;
      end
    end else if (address >= CounterBase && address < CounterBase + Tenants * Stride) begin
      tenant = (address - CounterBase) / Stride;
      offset = (address - CounterBase) % Stride;
      kind   = offset / 8;
      if (kind >= CountKinds) begin
        resp = Slverr;
      end else if (offset % 8 == 0) begin
        data = m_count[tenant][kind][31:0];
        m_shadow = 32'(m_count[tenant][kind][47:32]);
      end else begin
        data = m_shadow;
      end
    end else begin
      resp = Slverr;
    end
  endtask

  // DIRECTED STEPS
  // Directed sequences are lists of steps run by one executor, which keeps the number of
  // places the bus tasks are expanded small.
  typedef enum int {
    StepWrite,
    StepRead,
    StepEmpty,
    StepSharedFree,
    StepHeadroomHeld,
    StepFlipPending,
    StepUpdateError,
    StepLookupError,
    StepRecirculate,
    StepWait,
    StepIrq,
    StepReadAll
  } step_kind_e;

  typedef struct {
    step_kind_e  kind;
    int          address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } step_t;

  step_t steps[$];

  function automatic void add_step(step_kind_e kind, int address, logic [31:0] data = 0,
                                   logic [3:0] strobe = 4'hF);
    step_t step;
    step.kind = kind;
    step.address = address;
    step.data = data;
    step.strobe = strobe;
    steps.push_back(step);
  endfunction

  function automatic void add_write(int address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    add_step(StepWrite, address, data, strobe);
  endfunction

  function automatic void add_read(int address);
    add_step(StepRead, address);
  endfunction

  // AXI4-LITE MASTER
  // Channels are driven on the falling edge; ready and valid of the slave only change
  // on a rising edge, so what is seen there decides the next handshake. A reset drops
  // the request at once, and no request starts while the reset is asserted, because
  // ready rises with the reset between two falling edges.
  bit write_outstanding;
  bit read_outstanding;

  task automatic axi_write(int address, logic [31:0] data, logic [3:0] strobe,
                           output logic [1:0] resp, output bit aborted);
    int unsigned start_resets;
    start_resets = resets;
    resp = 'x;
    fork
      begin
        repeat ($urandom_range(3, 0)) @(negedge clk);
        while (!rst_n) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = AxilAddrWidth'(address);
        while (!s_axil_awready && resets == start_resets) @(negedge clk);
        if (resets == start_resets) @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = AxilAddrWidth'($urandom());
      end
      begin
        repeat ($urandom_range(3, 0)) @(negedge clk);
        while (!rst_n) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strobe;
        while (!s_axil_wready && resets == start_resets) @(negedge clk);
        if (resets == start_resets) @(negedge clk);
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = $urandom();
      end
    join
    write_outstanding = resets == start_resets;
    while (resets == start_resets) begin
      s_axil_bready = chance(ready_percent);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        @(negedge clk);
        s_axil_bready = 1'b0;
        break;
      end
      @(negedge clk);
    end
    s_axil_bready = 1'b0;
    write_outstanding = 1'b0;
    aborted = resets != start_resets;
  endtask

  task automatic axi_read(int address, output logic [31:0] data, output logic [1:0] resp,
                          output bit aborted);
    int unsigned start_resets;
    start_resets = resets;
    data = 'x;
    resp = 'x;
    repeat ($urandom_range(2, 0)) @(negedge clk);
    while (!rst_n) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = AxilAddrWidth'(address);
    while (!s_axil_arready && resets == start_resets) @(negedge clk);
    if (resets == start_resets) @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr = AxilAddrWidth'($urandom());
    read_outstanding = resets == start_resets;
    while (resets == start_resets) begin
      s_axil_rready = chance(ready_percent);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        @(negedge clk);
        s_axil_rready = 1'b0;
        break;
      end
      @(negedge clk);
    end
    s_axil_rready = 1'b0;
    read_outstanding = 1'b0;
    aborted = resets != start_resets;
  endtask

  // Configuration outputs against the model.
  pac_tenant_cfg_t [Tenants-1:0]      want_tenant_cfg;
  pac_epoch_cfg_t  [Tenants-1:0][1:0] want_epoch_cfg;
  logic            [Tenants-1:0]      want_active_epoch;

  int                                 want_reserve_sum;

  task automatic check_outputs();
    for (int t = 0; t < Tenants; t++) begin
      want_tenant_cfg[t].enable = m_enable[t];
      want_tenant_cfg[t].weight = WeightWidth'(m_weight[t]);
      want_tenant_cfg[t].limit = BudgetWidth'(m_limit[t]);
      want_tenant_cfg[t].reserve = BudgetWidth'(m_reserve[t]);
      want_tenant_cfg[t].xoff_level = BudgetWidth'(m_xoff_level[t]);
      want_active_epoch[t] = m_active[t];
      for (int epoch = 0; epoch < 2; epoch++) begin
        want_epoch_cfg[t][epoch].valid = m_valid[t][epoch];
        want_epoch_cfg[t][epoch].width = IndexWidthFieldWidth'(m_width[t][epoch]);
        want_epoch_cfg[t][epoch].base  = IndexAddrWidth'(m_base[t][epoch]);
        for (int position = 0; position < SelectBits; position++) begin
          want_epoch_cfg[t][epoch].position[position] =
              SelectPositionWidth'(m_position[t][epoch][position]);
        end
      end
    end
    if (regs_tenant_cfg !== want_tenant_cfg) begin
      report_error($sformatf("regs_tenant_cfg %h, expected %h", regs_tenant_cfg, want_tenant_cfg));
    end
    want_reserve_sum = 0;
    for (int t = 0; t < Tenants; t++) want_reserve_sum += m_reserve[t];
    if (regs_kb_reserve_sum !== BudgetWidth'(want_reserve_sum)) begin
      report_error($sformatf("reserve sum %0d, expected %0d", regs_kb_reserve_sum, want_reserve_sum
                   ));
    end
    if (regs_epoch_cfg !== want_epoch_cfg) begin
      report_error("regs_epoch_cfg differs from the model");
    end
    if (regs_active_epoch !== want_active_epoch) begin
      report_error($sformatf(
                   "regs_active_epoch %h, expected %h", regs_active_epoch, want_active_epoch));
    end
    if (int'(regs_update_gap) != m_update_gap) begin
      report_error($sformatf("regs_update_gap %0d, expected %0d", regs_update_gap, m_update_gap));
    end
  endtask

  // Write and compare the response with the model.
  task automatic write_check(int address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [1:0] want;
    logic [1:0] resp;
    bit         aborted;
    axi_write(address, data, strobe, resp, aborted);
    if (aborted) return;
    want = model_write(address, data, strobe);
    writes_done++;
    if (want == Slverr) begin
      writes_refused++;
    end else begin
      writes_taken[register_kind(address)]++;
    end
    if (resp !== want) begin
      report_error($sformatf(
                   "write %03h data %08h strobe %h: response %0d, expected %0d",
                   address,
                   data,
                   strobe,
                   resp,
                   want
                   ));
    end
  endtask

  task automatic read_check(int address);
    logic [31:0] want_data;
    logic [ 1:0] want_resp;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;
    axi_read(address, data, resp, aborted);
    if (aborted) return;
    model_read(address, want_data, want_resp);
    reads_done++;
    if (resp !== want_resp || data !== want_data) begin
      report_error($sformatf(
                   "read %03h: %08h response %0d, expected %08h response %0d",
                   address,
                   data,
                   resp,
                   want_data,
                   want_resp
                   ));
    end
  endtask

  task automatic read_all();
    add_step(StepReadAll, 0);
    run_steps();
  endtask

  // One write and one read at a time: the address channels must stay closed until the
  // response of the transaction in progress has been taken.
  always @(posedge clk) begin
    if (rst_n && write_outstanding && (s_axil_awready || s_axil_wready)) begin
      report_error("write channels open while a write is in progress");
    end
    if (rst_n && read_outstanding && s_axil_arready) begin
      report_error("read address channel open while a read is in progress");
    end
  end

  // EVENT SOURCES
  task automatic events_idle();
    sched_grant_kind_sc0 = PassNone;
    sched_grant_tenant_sc0 = TenantWidth'($urandom());
    sched_upd_slot_grant_sc0 = 1'b0;
    upd_sched_slot_tenant = TenantWidth'($urandom());
    ig_regs_stall = '0;
    bm_complete_rb0 = '0;
    upd_regs_error = '0;
    sched_regs_fence_done = '0;
    sched_regs_flip_done = '0;
  endtask

  task automatic drive_events();
    int tenant;
    events_idle();

    sched_grant_kind_sc0 = pac_pass_kind_e'($urandom_range(3, 0));
    if (sched_grant_kind_sc0 == PassFirst || sched_grant_kind_sc0 == PassNext) begin
      m_count[sched_grant_tenant_sc0][CountPass]++;
    end
    if (sched_grant_kind_sc0 == PassUpdate && chance(80)) begin
      sched_upd_slot_grant_sc0 = 1'b1;
      m_count[upd_sched_slot_tenant][CountUpdateSlot]++;
    end

    bm_complete_rb0 = pac_complete_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    bm_complete_rb0.valid = chance(70);
    if (bm_complete_rb0.valid && !bm_complete_rb0.recirculate) begin
      tenant = int'(bm_complete_rb0.tenant);
      case (bm_complete_rb0.result.status)
        StatusHit: m_count[tenant][CountHit]++;
        StatusMiss: m_count[tenant][CountMiss]++;
        StatusError: begin
          if (m_lookup_errors != 64'hFFFF_FFFF) m_lookup_errors++;
          m_err_status |= 1 << ErrLookup;
        end
        default: ;
      endcase
    end

    ig_regs_stall = Tenants'($urandom()) & Tenants'($urandom());
    for (int t = 0; t < Tenants; t++) if (ig_regs_stall[t]) m_count[t][CountBackpressure]++;

    if (chance(5)) begin
      upd_regs_error = ErrBits'($urandom_range(63, 1));
      if (m_update_errors != 64'hFFFF_FFFF) m_update_errors++;
      m_err_status |= int'(upd_regs_error);
    end

    sched_regs_fence_done = Tenants'($urandom()) & Tenants'($urandom()) & Tenants'($urandom());
    sched_regs_flip_done  = Tenants'($urandom()) & Tenants'($urandom()) & Tenants'($urandom());
    for (int t = 0; t < Tenants; t++) begin
      if (sched_regs_fence_done[t]) m_fence_done[t]++;
      if (sched_regs_flip_done[t]) begin
        m_flip_done[t]++;
        m_active[t] = !m_active[t];
      end
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (cycle > 1 && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid
                        || s_axil_rvalid || irq)) begin
        report_error("AXI4-Lite port or irq active in reset");
      end
      events_idle();
      events_driving = 1'b0;
    end else if (events_on) begin
      drive_events();
      events_driving = 1'b1;
    end else if (events_driving) begin
      events_idle();
      events_driving = 1'b0;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED tb_regs: watchdog after %0d cycles", cycle);
  end

  // SEQUENCES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Directed sequences drive the event inputs themselves while the random source is off.
  task automatic quiesce();
    events_on = 1'b0;
    wait_cycles(5);
  endtask

  task automatic run_events(int unsigned count);
    events_on = 1'b1;
    wait_cycles(count);
    quiesce();
  endtask

  task automatic check_irq();
    bit want;
    want = (m_err_status & m_irq_enable) != 0;
    if (irq !== want) report_error($sformatf("irq %b, expected %b", irq, want));
  endtask

  task automatic apply_reset(int unsigned length);
    @(negedge clk);
    #0.2;
    rst_n = 1'b0;
    resets++;
    repeat (length) @(negedge clk);
    model_reset();
    #0.2;
    rst_n = 1'b1;
  endtask

  task automatic random_inputs();
    for (int t = 0; t < Tenants; t++) begin
      kb_regs_empty[t] = chance(70);
      sched_regs_flip_pending[t] = chance(20);
      sched_regs_fence_pending[t] = chance(20);
    end
    key_xoff = Tenants'($urandom());
    kb_regs_shared_free = BudgetWidth'($urandom_range(IdleSharedFree, 0));
    kb_regs_headroom_held = BudgetWidth'($urandom_range(BufferHeadroomEntries, 0));
  endtask

  // A value that passes the field rules more often than random data.
  function automatic logic [31:0] plausible_data(int address);
    int offset;
    int width;
    int limit;
    int reserve;
    int level;
    logic [31:0] data;
    data = $urandom();
    if (address == 'h004) return $urandom_range(70, 0);
    if (address < TenantBase || address >= TenantBase + Tenants * Stride) return data;
    offset = (address - TenantBase) % Stride;
    if (offset == 'h00)
      return {16'($urandom()), 8'($urandom_range(255, chance(90))), 7'b0, 1'($urandom())};
    if (offset == 'h04) begin
      limit   = $urandom_range(BufferLimitMax + 2, BufferLimitMin - 1);
      reserve = $urandom_range(chance(80) ? 8 : limit + 1, BufferReserveMin - 1);
      level   = chance(90) ? $urandom_range(reserve, 0) : $urandom_range(255, 0);
      return {8'($urandom()), 8'(level), 8'(reserve), 8'(limit)};
    end
    if (offset == 'h10 || offset == 'h24) begin
      width = $urandom_range(IndexWidthMax + 1, IndexWidthMin - 1);
      data[31] = chance(85);
      data[30:21] = 10'($urandom());
      data[20:16] = 5'(width);
      data[15:0] = 16'($urandom_range(INDEX_DEPTH - 1, 0));
      if (chance(85)) data[15:0] = data[15:0] & ~16'((1 << width) - 1);
      return data;
    end
    if (!IsV6 && chance(80)) data &= 32'h3F3F3F3F;
    return data;
  endfunction

  task automatic random_address(output int address);
    case ($urandom_range(
        9, 0
    ))
      0: address = $urandom_range(AddressSpace - 1, 0);
      1: address = 4 * $urandom_range(15, 0);
      2: address = CounterBase + 4 * $urandom_range(Tenants * Stride / 4 - 1, 0);
      default: address = TenantBase + 4 * $urandom_range(Tenants * Stride / 4 - 1, 0);
    endcase
    if (chance(97)) address &= ~3;
  endtask

  task automatic reset_values();
    read_all();
    check_irq();
  endtask

  // Every register written with random and plausible data, then read back.
  task automatic random_writes(int unsigned count);
    int address;
    logic [3:0] strobe;
    for (int index = 0; index < count; index++) begin
      if (index % 200 == 0) random_inputs();
      random_address(address);
      strobe = chance(95) ? 4'hF : 4'($urandom());
      add_write(address, chance(70) ? plausible_data(address) : $urandom(), strobe);
      if (chance(30)) add_read(address);
      run_steps();
      if (index % 1000 == 999) begin
        read_all();
        run_events($urandom_range(300, 50));
        read_all();
        check_irq();
      end
    end
  endtask

  task automatic run_step(step_t step);
    case (step.kind)
      StepWrite: begin
        write_check(step.address, step.data, step.strobe);
        if (!events_driving) check_outputs();
      end
      StepRead: read_check(step.address);
      StepReadAll: begin
        for (int address = 0; address < AddressSpace; address += 4) read_check(address);
        if (!events_driving) check_outputs();
      end
      StepEmpty: kb_regs_empty[step.address] = step.data[0];
      StepSharedFree: kb_regs_shared_free = step.data[BudgetWidth-1:0];
      StepHeadroomHeld: kb_regs_headroom_held = step.data[BudgetWidth-1:0];
      StepFlipPending: sched_regs_flip_pending[step.address] = step.data[0];
      StepUpdateError, StepLookupError, StepRecirculate: begin
        // one pulse, then the status, both counts and the interrupt settle
        @(negedge clk);
        if (step.kind == StepUpdateError) begin
          upd_regs_error = step.data[ErrBits-1:0];
          m_update_errors++;
          m_err_status |= int'(step.data[ErrBits-1:0]);
        end else begin
          bm_complete_rb0 = '0;
          bm_complete_rb0.valid = 1'b1;
          bm_complete_rb0.recirculate = step.kind == StepRecirculate;
          bm_complete_rb0.result.status = StatusError;
          if (step.kind == StepLookupError) begin
            m_lookup_errors++;
            m_err_status |= 1 << ErrLookup;
          end
        end
        @(negedge clk);
        events_idle();
        wait_cycles(3);
      end
      StepWait: wait_cycles(step.address);
      default: check_irq();
    endcase
  endtask

  // The executor takes a step off the list only once it is done.
  initial begin
    forever begin
      @(negedge clk);
      while (steps.size() != 0) begin
        run_step(steps[0]);
        void'(steps.pop_front());
      end
    end
  end

  task automatic run_steps();
    while (steps.size() != 0) @(negedge clk);
  endtask

  // Each refusal rule alone, from a known state.
  task automatic directed_refusals();
    int t;
    int other;
    kb_regs_empty = '1;
    sched_regs_flip_pending = '0;
    t = 3;
    other = 9;

    // strobes, unmapped and read-only
    add_write('h004, 16, 4'h7);
    add_write('h004, 16, 4'h0);
    add_write('h0F0, 0);
    add_write('h03C, 0);
    add_write('h002, 16);
    add_write('h000, 0);
    add_write('h010, 0);
    add_write('h024, 0);
    add_write(TenantBase + t * Stride + 'h08, 0);
    add_write(TenantBase + t * Stride + 'h0C, 0);
    add_write(TenantBase + t * Stride + 'h38, 0);
    add_write(CounterBase + t * Stride + 8, 0);
    add_write(CounterBase + t * Stride + 'h28, 0);
    add_read('h0F0);
    add_read(TenantBase + t * Stride + 'h3C);
    add_read(CounterBase + t * Stride + 'h2C);
    add_read('h801);

    // UPDATE_GAP bounds
    add_write('h004, 1);
    add_write('h004, 65);
    add_write('h004, 2);
    add_write('h004, 64);
    add_write('h004, 0);

    // weight and enable
    add_write(TenantBase + t * Stride, 32'h0000_0000);
    add_write(TenantBase + t * Stride, 32'h0000_0201);
    add_write(TenantBase + t * Stride + 'h10, 32'h800A_0400);
    add_write(TenantBase + t * Stride, 32'h0000_0201);
    add_read(TenantBase + t * Stride);

    // buffer field rules, each alone where the others allow it
    add_step(StepSharedFree, 0, IdleSharedFree);
    add_write(TenantBase + t * Stride + 4, 32'h0002_0303);
    add_write(TenantBase + t * Stride + 4, 32'h0003_041D);
    add_write(TenantBase + t * Stride + 4, 32'h0003_041C);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0404);
    add_write(TenantBase + t * Stride + 4, 32'h0002_0310);
    add_write(TenantBase + t * Stride + 4, 32'h0003_1110);
    add_write(TenantBase + t * Stride + 4, 32'h0003_1010);
    add_write(TenantBase + t * Stride + 4, 32'h0004_0410);
    add_write(TenantBase + t * Stride + 4, 32'h0010_0810);
    add_write(TenantBase + t * Stride + 4, 32'h0008_0810);
    add_write(TenantBase + t * Stride + 4, 32'h0007_0810);
    add_write(TenantBase + t * Stride + 4, 32'h0050_1C1C);
    add_write(TenantBase + t * Stride + 4, 32'h001C_1C1C);
    add_write(TenantBase + t * Stride + 4, 32'h001B_1C1C);
    add_read(TenantBase + t * Stride + 4);
    add_write(TenantBase + t * Stride + 4, 32'h0000_0404);
    add_read(TenantBase + t * Stride + 4);

    // sum of the reserves, with a free count no key buffer reports, so that the raise
    // rule stays out of the way
    add_step(StepSharedFree, 0, 255);
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      add_write(TenantBase + tenant * Stride + 4, 32'h0003_0718);
    end
    add_write(TenantBase + other * Stride + 4, 32'h0003_0B18);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0818);
    add_write(TenantBase + other * Stride + 4, 32'h0003_0C18);
    add_write(TenantBase + other * Stride + 4, 32'h0003_0718);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0818);
    add_read(TenantBase + t * Stride + 4);

    // reserve of a tenant that holds entries
    add_step(StepEmpty, t, 0);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0618);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0918);
    add_write(TenantBase + t * Stride + 4, 32'h0005_081C);
    add_write(TenantBase + t * Stride + 4, 32'h0002_0808);
    add_step(StepEmpty, t, 1);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0618);
    add_read(TenantBase + t * Stride + 4);

    // a raise must leave the margin of free shared entries, a cut never has to
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      add_write(TenantBase + tenant * Stride + 4, 32'h0003_0418);
    end
    add_step(StepSharedFree, 0, 10);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0B18);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0A18);
    add_step(StepSharedFree, 0, 3);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0418);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0518);
    add_step(StepSharedFree, 0, 0);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0418);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0518);
    add_write(TenantBase + t * Stride + 4, 32'h0002_041C);
    add_read(TenantBase + t * Stride + 4);
    add_step(StepSharedFree, 0, 5);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0518);

    // held headroom keys count against a raise
    add_write(TenantBase + t * Stride + 4, 32'h0003_0418);
    add_step(StepSharedFree, 0, 10);
    add_step(StepHeadroomHeld, 0, 3);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0818);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0718);
    add_read(TenantBase + t * Stride + 4);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0418);
    add_step(StepHeadroomHeld, 0, 7);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0518);
    add_step(StepHeadroomHeld, 0, 5);
    add_write(TenantBase + t * Stride + 4, 32'h0003_0518);
    add_read(TenantBase + t * Stride + 4);
    add_step(StepHeadroomHeld, 0, 0);
    add_step(StepSharedFree, 0, IdleSharedFree);

    // epoch sets: active while enabled, inactive while flipping
    add_write(TenantBase + t * Stride + 'h14, 32'h0102_0304);
    add_write(TenantBase + t * Stride + 'h28, 32'h0506_0708);
    add_step(StepFlipPending, t, 1);
    add_write(TenantBase + t * Stride + 'h24, 32'h800A_0800);
    add_write(TenantBase + t * Stride + 'h30, 32'h0000_0000);
    add_step(StepFlipPending, t, 0);

    // region rules
    add_write(TenantBase + t * Stride + 'h24, 32'h8009_0000);
    add_write(TenantBase + t * Stride + 'h24, 32'h8011_0000);
    add_write(TenantBase + t * Stride + 'h24, 32'h800B_0400);
    add_write(TenantBase + t * Stride + 'h24, 32'h800D_0000 | (INDEX_DEPTH & 32'hE000));
    add_write(TenantBase + t * Stride + 'h24, 32'h800A_0400);
    add_write(TenantBase + t * Stride + 'h24, 32'h800B_0000);
    add_write(TenantBase + other * Stride + 'h10, 32'h800A_0400);
    add_write(TenantBase + other * Stride + 'h10, 32'h800A_0C00);
    add_write(TenantBase + other * Stride + 'h24, 32'h800C_0000);
    add_write(TenantBase + other * Stride + 'h24, 32'h0011_1234);
    add_write(TenantBase + t * Stride + 'h24, 32'h800A_0800);
    add_write(TenantBase + t * Stride + 'h24, 32'h000A_0800);
    add_write(TenantBase + t * Stride + 'h24, 32'h800A_0800);
    add_write(TenantBase + t * Stride + 'h2C, 32'h4000_0000);
    add_write(TenantBase + t * Stride + 'h2C, 32'h0000_0080);
    add_write(TenantBase + t * Stride + 'h2C, 32'h3F3F_3F3F);
    for (int offset = 0; offset < Stride; offset += 4) begin
      add_read(TenantBase + t * Stride + offset);
      add_read(TenantBase + other * Stride + offset);
    end

    // a region may end exactly at the top of the index, never past it
    if (INDEX_DEPTH < 65536)
      add_write(TenantBase + other * Stride + 'h24, 32'h800A_0000 | INDEX_DEPTH);
    add_write(TenantBase + other * Stride + 'h24, 32'h800A_0000 | (INDEX_DEPTH - 1024));
    add_read(TenantBase + other * Stride + 'h24);

    // disabling is always allowed, and frees the active set once the keys are gone
    add_write(TenantBase + t * Stride, 32'h0000_0200);
    add_step(StepEmpty, t, 0);
    add_write(TenantBase + t * Stride + 'h10, 32'h0000_0000);
    add_write(TenantBase + t * Stride + 'h18, 32'h0000_0000);
    add_step(StepEmpty, t, 1);
    add_write(TenantBase + t * Stride + 'h10, 32'h0000_0000);
    add_write(TenantBase + t * Stride, 32'h0000_0201);
    add_read(TenantBase + t * Stride);
    run_steps();
  endtask

  // Error bits, counts, W1C and the interrupt.
  task automatic errors_and_irq();
    bit clearing;
    quiesce();
    for (int bit_index = 0; bit_index < ErrBits; bit_index++) begin
      add_step((bit_index == ErrLookup) ? StepLookupError : StepUpdateError, 0, 1 << bit_index);
      add_read('h008);
      add_read('h010);
      add_read('h014);
      add_step(StepIrq, 0);
      add_write('h00C, 1 << bit_index);
      add_step(StepWait, 3);
      add_step(StepIrq, 0);
      add_write('h008, ~(1 << bit_index));
      add_read('h008);
      add_write('h008, 1 << bit_index);
      add_step(StepWait, 3);
      add_step(StepIrq, 0);
      add_read('h008);
    end

    // several bits in one pulse count once, and a recirculating pass is no result
    add_step(StepUpdateError, 0, 32'h35);
    add_step(StepRecirculate, 0);
    add_read('h008);
    add_read('h010);
    add_read('h014);
    add_write('h00C, 32'h7F);
    run_steps();

    // errors arriving through a clearing write stay set; the checker sees the commit cycle
    clearing = 1'b1;
    fork
      begin
        while (clearing) begin
          @(negedge clk);
          upd_regs_error = ErrBits'(1) << ErrRange;
          m_update_errors++;
        end
        @(negedge clk);
        upd_regs_error = '0;
      end
      begin
        wait_cycles(2);
        add_write('h008, 32'h7F);
        run_steps();
        clearing = 1'b0;
      end
    join
    m_err_status = 1 << ErrRange;
    add_step(StepWait, 3);
    add_read('h008);
    add_read('h010);
    add_step(StepIrq, 0);
    add_write('h008, 32'h7F);
    add_step(StepWait, 3);
    add_step(StepIrq, 0);
    add_read('h008);
    run_steps();

    // Saturation of the error counts, from a preset near the top. Verilator refuses a force
    // on a flop of a single always_ff, so this part runs in the event-driven simulator only.
`ifndef VERILATOR
    update_error_preset = 32'hFFFF_FFFE;
    lookup_error_preset = 32'hFFFF_FFFD;
    force u_dut.update_error_count_q = update_error_preset;
    force u_dut.lookup_error_count_q = lookup_error_preset;
    @(negedge clk);
    release u_dut.update_error_count_q;
    release u_dut.lookup_error_count_q;
    m_update_errors = 64'hFFFF_FFFE;
    m_lookup_errors = 64'hFFFF_FFFD;
    run_events(400);
    add_read('h010);
    add_read('h014);
    run_steps();
`endif
  endtask

  // A LO read and the following HI read return one sample even when the low word wraps
  // in between. The counter is preset near the wrap by force.
  task automatic counter_tearing();
    int                     tenant;
    int                     kind;
    int                     address;
    logic            [31:0] low;
    logic            [31:0] high;
    logic            [ 1:0] resp;
    bit                     aborted;
    longint unsigned        count_start;
    longint unsigned        count_end;
    longint unsigned        seen;

    quiesce();
    for (int trial = 0; trial < 40; trial++) begin
      tenant = $urandom_range(Tenants - 1, 0);
      kind = (trial % 2 == 0) ? CountBackpressure : CountPass;
      address = CounterBase + tenant * Stride + kind * 8;
      m_count[tenant][kind] = {16'b0, 16'($urandom()), 32'hFFFF_FFFF - 32'($urandom_range(12, 0))};
      if (trial == 0) m_count[tenant][kind][47:32] = 16'hFFFF;
      for (int t = 0; t < Tenants; t++) begin
        for (int k = 0; k < CountKinds; k++) count_preset[t][k] = m_count[t][k][CounterWidth-1:0];
      end
      // The preset is a jump that the step assertion of the counter checker would report.
      $assertoff(0, tb_regs.u_counters.u_checker);
      force u_counters.count_q = count_preset;
      @(negedge clk);
      release u_counters.count_q;
      @(negedge clk);
      $asserton(0, tb_regs.u_counters.u_checker);

      // count this counter every cycle during the two reads
      fork
        begin
          for (int step = 0; step < 40; step++) begin
            @(negedge clk);
            if (kind == CountBackpressure) begin
              ig_regs_stall = Tenants'(1) << tenant;
            end else begin
              sched_grant_kind_sc0   = PassNext;
              sched_grant_tenant_sc0 = TenantWidth'(tenant);
            end
            m_count[tenant][kind] = (m_count[tenant][kind] + 1) & CountWrap;
          end
          @(negedge clk);
          events_idle();
        end
        begin
          wait_cycles(3);
          count_start = m_count[tenant][kind];
          axi_read(address, low, resp, aborted);
          count_end = m_count[tenant][kind];
          axi_read(address + 4, high, resp, aborted);
          seen = {16'b0, high[15:0], low};
          if (high[31:16] != 0) report_error("counter HI read with upper bits set");
          // the sample may lag the model by the two cycles of event sampling
          if (((seen - count_start + 2) & CountWrap) > ((count_end - count_start + 2) & CountWrap))
              begin
            report_error($sformatf(
                         "counter %0d of tenant %0d read %012h between %012h and %012h",
                         kind,
                         tenant,
                         seen,
                         count_start,
                         count_end
                         ));
          end
        end
      join
      add_step(StepWait, 4);
      add_read(address);
      add_read(address + 4);
      run_steps();
    end

    // HI alone returns the shadow of the last LO read
    add_read(CounterBase + 'h24);
    add_read(CounterBase + 5 * Stride + 4);
    run_steps();
  endtask

  // A flip that completes in the commit cycle of an epoch-set write counts as done. The
  // pulse is timed on the commit stage of the register block.
  task automatic flip_at_commit();
    int t;
    int epoch;
    int waited;
    t = 6;
    quiesce();
    kb_regs_empty = '1;
    sched_regs_flip_pending = '0;
    add_write(TenantBase + t * Stride, 32'h0000_0100);
    run_steps();
    for (int trial = 0; trial < 4; trial++) begin
      sched_regs_flip_pending[t] = 1'b1;
      epoch = (trial % 2 == 0) ? 1 - int'(m_active[t]) : int'(m_active[t]);
      fork
        begin
          waited = 0;
          @(negedge clk);
          while (!u_dut.write_valid_wr1 && waited < 100) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 100) report_error("no commit cycle seen");
          sched_regs_flip_done[t] = 1'b1;
          m_active[t] = !m_active[t];
          m_flip_done[t]++;
          @(negedge clk);
          sched_regs_flip_done = '0;
        end
        begin
          add_write(TenantBase + t * Stride + 'h14 + epoch * 'h14, $urandom() & 32'h3F3F3F3F);
          run_steps();
        end
      join
      sched_regs_flip_pending[t] = 1'b0;
      add_read(TenantBase + t * Stride + 'h08);
      add_read(TenantBase + t * Stride + 'h0C);
      add_read(TenantBase + t * Stride + 'h14);
      add_read(TenantBase + t * Stride + 'h28);
      add_read('h020);
      run_steps();
    end
  endtask

  // Reads and writes in flight together, on different registers.
  task automatic overlapped_traffic();
    quiesce();
    kb_regs_empty = '1;
    sched_regs_flip_pending = '0;
    fork
      begin
        int address;
        for (int index = 0; index < 150; index++) begin
          address = TenantBase + 2 * Stride + 4 * $urandom_range(1, 0);
          write_check(address, plausible_data(address));
        end
      end
      begin
        for (int index = 0; index < 150; index++) begin
          read_check(chance(50) ? 4 * $urandom_range(11, 0
                     ) : TenantBase + 7 * Stride + 4 * $urandom_range(13, 0));
        end
      end
    join
  endtask

  // Reset in the middle of transactions and events, then an access in the first cycle.
  task automatic reset_in_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;
    events_on = 1'b1;
    fork
      begin
        for (int index = 0; index < 20; index++) begin
          write_check(TenantBase + 5 * Stride + 4, plausible_data(TenantBase + 5 * Stride + 4));
        end
      end
      begin
        wait_cycles($urandom_range(60, 5));
        apply_reset($urandom_range(3, 1));
      end
    join
    quiesce();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    apply_reset(2);

    // the port must take a request in the first cycle after reset
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = 'h004;
    #0.1;
    if (!s_axil_arready) report_error("arready low in the first cycle after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    wait_cycles(4);
    s_axil_rready = 1'b1;
    data = s_axil_rdata;
    resp = s_axil_rresp;
    if (!s_axil_rvalid || data != 8 || resp != Okay) begin
      report_error(
          $sformatf(
          "first read count_end reset: valid %b data %0d response %0d", s_axil_rvalid, data, resp));
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
    reset_values();
  endtask

  // MAIN
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // a falling edge on the reset, so flops that start at random see it before any clock
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    kb_regs_empty = '1;
    kb_regs_shared_free = BudgetWidth'(IdleSharedFree);
    kb_regs_headroom_held = '0;
    sched_regs_flip_pending = '0;
    sched_regs_fence_pending = '0;
    key_xoff = '0;
    events_on = 1'b0;
    ready_percent = 60;
    events_idle();
    model_reset();
    wait_cycles(4);
    #0.2;
    rst_n = 1'b1;

    reset_values();
    random_inputs();
    read_all();
    kb_regs_empty = '1;
    sched_regs_flip_pending = '0;
    $display("tb_regs: refusals at cycle %0d", cycle);
    directed_refusals();
    $display("tb_regs: errors and irq at cycle %0d", cycle);
    errors_and_irq();
    $display("tb_regs: counter tearing at cycle %0d", cycle);
    counter_tearing();
    $display("tb_regs: flip at commit at cycle %0d", cycle);
    flip_at_commit();
    $display("tb_regs: overlapped traffic at cycle %0d", cycle);
    overlapped_traffic();
    $display("tb_regs: random writes at cycle %0d", cycle);
    random_writes(RandomWrites);
    run_events(2000);
    read_all();
    $display("tb_regs: reset in traffic at cycle %0d", cycle);
    reset_in_traffic();
    ready_percent = 100;
    $display("tb_regs: random writes at cycle %0d", cycle);
    random_writes(1000);

    $display("tb_regs: %0d writes (%0d refused), %0d reads, %0d resets", writes_done,
             writes_refused, reads_done, resets);
    for (kind_e kind = KindGap; kind < KindOther; kind = kind_e'(kind + 1)) begin
      $display("  %s: %0d writes taken", kind.name(), writes_taken[kind]);
      if (writes_taken[kind] < 10) begin
        report_error($sformatf("only %0d writes of %s taken", writes_taken[kind], kind.name()));
      end
    end
    if (writes_taken[KindOther] != 0) report_error("a write to a read-only register was taken");
    for (
        buffer_rule_e rule = RuleLimitLow; rule < BufferRules; rule = buffer_rule_e'(rule + 1)
    ) begin
      $display("  BUFFER %s: %0d refusals, %0d by this rule alone", rule.name(), rule_hits[rule],
               rule_sole[rule]);
      // a LIMIT below 4 always leaves RESERVE below 4 or above LIMIT too
      if (rule_hits[rule] == 0 || (rule != RuleLimitLow && rule_sole[rule] == 0)) begin
        report_error($sformatf("BUFFER rule %s not covered alone", rule.name()));
      end
    end
    $display("  reserve raises taken at the margin: %0d", raises_at_margin);
    if (raises_at_margin == 0) report_error("reserve raise at the margin not covered");
    if (errors != 0) $fatal(1, "TEST FAILED tb_regs: %0d errors", errors);
    $display("TEST PASSED tb_regs");
    $finish;
  end

endmodule
