// Register block behind AXI4-Lite, with the counter reads passed to the counter unit.
module pac_regs
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096,
    parameter int INDEX_DEPTH = 65536
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic            [     AxilAddrWidth-1:0]      s_axil_awaddr,
    input  logic                                          s_axil_awvalid,
    output logic                                          s_axil_awready,
    input  logic            [     AxilDataWidth-1:0]      s_axil_wdata,
    input  logic            [   AxilDataWidth/8-1:0]      s_axil_wstrb,
    input  logic                                          s_axil_wvalid,
    output logic                                          s_axil_wready,
    output logic            [                   1:0]      s_axil_bresp,
    output logic                                          s_axil_bvalid,
    input  logic                                          s_axil_bready,
    input  logic            [     AxilAddrWidth-1:0]      s_axil_araddr,
    input  logic                                          s_axil_arvalid,
    output logic                                          s_axil_arready,
    output logic            [     AxilDataWidth-1:0]      s_axil_rdata,
    output logic            [                   1:0]      s_axil_rresp,
    output logic                                          s_axil_rvalid,
    input  logic                                          s_axil_rready,
    output logic                                          irq,
    output pac_tenant_cfg_t [           Tenants-1:0]      regs_tenant_cfg,
    output logic            [       BudgetWidth-1:0]      regs_kb_reserve_sum,
    output pac_epoch_cfg_t  [           Tenants-1:0][1:0] regs_epoch_cfg,
    output logic            [           Tenants-1:0]      regs_active_epoch,
    output logic            [          GapWidth-1:0]      regs_update_gap,
    input  logic            [           Tenants-1:0]      sched_regs_fence_pending,
    input  logic            [           Tenants-1:0]      sched_regs_flip_pending,
    input  logic            [           Tenants-1:0]      sched_regs_fence_done,
    input  logic            [           Tenants-1:0]      sched_regs_flip_done,
    input  logic            [           Tenants-1:0]      kb_regs_empty,
    input  logic            [       BudgetWidth-1:0]      kb_regs_shared_free,
    input  logic            [       BudgetWidth-1:0]      kb_regs_headroom_held,
    input  logic            [           Tenants-1:0]      key_xoff,
    input  pac_complete_t                                 bm_complete_rb0,
    input  logic            [           ErrBits-1:0]      upd_regs_error,
    output logic            [       TenantWidth-1:0]      regs_counters_tenant_rd1,
    output logic            [$clog2(CountKinds)-1:0]      regs_counters_kind_rd1,
    output logic                                          regs_counters_high_rd1,
    output logic                                          regs_counters_capture_rd1,
    input  logic            [     AxilDataWidth-1:0]      counters_regs_data_rd1
);

  // MAP CONSTANTS
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int WordWidth = 4;
  localparam int WindowWidth = 6;
  localparam int TenantWindowFirst = 'h100 >> 6;
  localparam int CounterWindowFirst = 'h800 >> 6;
  localparam int SelectWords = SelectBits / 4;
  localparam int SelectWordWidth = $clog2(SelectWords);
  localparam int CounterIndexWidth = $clog2(CountKinds);
  localparam int DoneCountWidth = 16;
  localparam int ErrorCountWidth = 32;
  localparam int ReserveSumWidth = 11;
  localparam int RegionEndWidth = IndexAddrWidth + 1;
  localparam logic [7:0] SelectSpareMask = 8'(16'h00FF << SelectPositionWidth);
  localparam logic [ReserveSumWidth-1:0] ReserveSumReset = ReserveSumWidth'(Tenants * DefaultReserve);
  localparam logic [7:0] IdVersion = 8'h01;
  localparam logic [7:0] IdVariant = IsV6 ? 8'd6 : 8'd4;
  localparam logic [15:0] IdMagic = 16'hAC1D;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegUpdateGap,
    RegErrStatus,
    RegIrqEnable,
    RegUpdateErrorCount,
    RegLookupErrorCount,
    RegFencePending,
    RegFlipPending,
    RegActiveEpoch,
    RegXoff,
    RegBucketRows,
    RegIndexDepth,
    RegConfig,
    RegBuffer,
    RegStatus,
    RegDoneCount,
    RegRegion,
    RegSelect,
    RegCountLow,
    RegCountHigh
  } register_e;

  typedef struct packed {
    register_e                    name;
    logic [TenantWidth-1:0]       tenant;
    logic                         epoch;
    logic [SelectWordWidth-1:0]   select_word;
    logic [CounterIndexWidth-1:0] counter;
  } address_t;

  typedef struct packed {
    logic                            valid;
    logic [9:0]                      spare;
    logic [IndexWidthFieldWidth-1:0] width;
    logic [IndexAddrWidth-1:0]       base;
  } region_word_t;

  typedef struct packed {
    logic [7:0]             spare;
    logic [BudgetWidth-1:0] xoff_level;
    logic [BudgetWidth-1:0] reserve;
    logic [BudgetWidth-1:0] limit;
  } buffer_word_t;

  typedef struct packed {
    logic [15:0]            spare;
    logic [WeightWidth-1:0] weight;
    logic [6:0]             reserved;
    logic                   enable;
  } config_word_t;

  function automatic address_t decode_address(input logic [AxilAddrWidth-1:0] address);
    address_t                   decoded;
    logic     [WindowWidth-1:0] window;
    logic     [  WordWidth-1:0] word;
    decoded = '0;
    decoded.name = RegNone;
    window = address[AxilAddrWidth-1-:WindowWidth];
    word = address[WordWidth+1:2];
    if (address[1:0] == 2'b00) begin
      if (window == '0) begin
        case (word)
          4'h0: decoded.name = RegId;
          4'h1: decoded.name = RegUpdateGap;
          4'h2: decoded.name = RegErrStatus;
          4'h3: decoded.name = RegIrqEnable;
          4'h4: decoded.name = RegUpdateErrorCount;
          4'h5: decoded.name = RegLookupErrorCount;
          4'h6: decoded.name = RegFencePending;
          4'h7: decoded.name = RegFlipPending;
          4'h8: decoded.name = RegActiveEpoch;
          4'h9: decoded.name = RegXoff;
          4'hA: decoded.name = RegBucketRows;
          4'hB: decoded.name = RegIndexDepth;
          default: decoded.name = RegNone;
        endcase
      end else if (int'(window) >= TenantWindowFirst && int'(window) < TenantWindowFirst + Tenants)
          begin
        decoded.tenant = TenantWidth'(int'(window) - TenantWindowFirst);
        case (word)
          4'h0: decoded.name = RegConfig;
          4'h1: decoded.name = RegBuffer;
          4'h2: decoded.name = RegStatus;
          4'h3: decoded.name = RegDoneCount;
          4'h4, 4'h9: decoded.name = RegRegion;
          4'h5, 4'h6, 4'h7, 4'h8, 4'hA, 4'hB, 4'hC, 4'hD: decoded.name = RegSelect;
          default: decoded.name = RegNone;
        endcase
        decoded.epoch = word >= 4'h9;
        decoded.select_word = SelectWordWidth'(word - (word >= 4'h9 ? 4'hA : 4'h5));
      end else if (int'(window) >= CounterWindowFirst && int'(window) < CounterWindowFirst + Tenants)
          begin
        decoded.tenant  = window[TenantWidth-1:0];
        decoded.counter = word[WordWidth-1:1];
        if (int'(decoded.counter) < CountKinds) begin
          decoded.name = word[0] ? RegCountHigh : RegCountLow;
        end
      end
    end
    return decoded;
  endfunction

  function automatic logic [IndexAddrWidth-1:0] region_mask(
      input logic [IndexWidthFieldWidth-1:0] width);
    logic [IndexAddrWidth-1:0] mask;
    for (int bit_index = 0; bit_index < IndexAddrWidth; bit_index++) begin
      mask[bit_index] = bit_index >= int'(width);
    end
    return mask;
  endfunction

  // STATE
  logic     [        ErrBits-1:0]                     err_status_q;
  logic     [        ErrBits-1:0]                     irq_enable_q;
  logic     [ErrorCountWidth-1:0]                     update_error_count_q;
  logic     [ErrorCountWidth-1:0]                     lookup_error_count_q;
  logic     [        Tenants-1:0][DoneCountWidth-1:0] fence_done_count_q;
  logic     [        Tenants-1:0][DoneCountWidth-1:0] flip_done_count_q;
  logic     [ReserveSumWidth-1:0]                     reserve_sum_q;

  // WRITE CHANNELS
  logic                                               aw_held_q;
  logic                                               w_held_q;
  logic                                               write_started_q;
  address_t                                           write_address_q;
  logic     [  AxilDataWidth-1:0]                     write_data_q;
  logic     [AxilDataWidth/8-1:0]                     write_strobe_q;
  logic                                               write_start_wr0;

  assign s_axil_awready  = rst_n && !aw_held_q;
  assign s_axil_wready   = rst_n && !w_held_q;
  assign write_start_wr0 = aw_held_q && w_held_q && !write_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      write_started_q <= 1'b0;
    end else if (s_axil_bvalid && s_axil_bready) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      write_started_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end
      if (write_start_wr0) begin
        write_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_address_q <= decode_address(s_axil_awaddr);
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  // WRITE CHECKS, FIRST CYCLE
  // Field rules and the overlap compare against the other 31 sets. Only this write port
  // changes their inputs, so they still hold in the commit cycle.
  region_word_t                            write_region;
  buffer_word_t                            write_buffer;
  config_word_t                            write_config;
  logic                                    unused_write_bits;
  logic         [ IndexAddrWidth-1:0]      write_mask_wr0;
  logic         [        Tenants-1:0][1:0] overlap_wr0;
  logic         [ReserveSumWidth-1:0]      reserve_sum_wr0;
  logic         [ RegionEndWidth-1:0]      region_end_wr0;
  logic         [    BudgetWidth-1:0]      reserve_now_wr0;
  logic         [    BudgetWidth-1:0]      reserve_raise_wr0;
  logic                                    writable_wr0;
  logic                                    field_error_wr0;

  assign write_region = region_word_t'(write_data_q);
  assign write_buffer = buffer_word_t'(write_data_q);
  assign write_config = config_word_t'(write_data_q);
  assign unused_write_bits = ^{write_region.spare, write_buffer.spare, write_config.spare,
                               write_config.reserved, write_address_q.counter};
  assign write_mask_wr0 = region_mask(write_region.width);
  assign reserve_sum_wr0 = reserve_sum_q
      - ReserveSumWidth'(regs_tenant_cfg[write_address_q.tenant].reserve)
      + ReserveSumWidth'(write_buffer.reserve);
  assign reserve_now_wr0 = regs_tenant_cfg[write_address_q.tenant].reserve;
  assign region_end_wr0 = RegionEndWidth'(write_region.base)
      + (RegionEndWidth'(1) << write_region.width);
  assign reserve_raise_wr0 = (write_buffer.reserve > reserve_now_wr0)
      ? write_buffer.reserve - reserve_now_wr0 : '0;

  always_comb begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        overlap_wr0[tenant][epoch] = regs_epoch_cfg[tenant][epoch].valid
            && !(tenant == int'(write_address_q.tenant) && epoch == int'(write_address_q.epoch))
            && ((write_region.base ^ regs_epoch_cfg[tenant][epoch].base) & write_mask_wr0
                & region_mask(regs_epoch_cfg[tenant][epoch].width)) == '0;
      end
    end
  end

  always_comb begin
    writable_wr0 = 1'b1;
    field_error_wr0 = 1'b0;
    case (write_address_q.name)
      RegUpdateGap: begin
        field_error_wr0 = write_data_q[GapWidth-1:0] < GapWidth'(UpdateGapMin)
            || write_data_q[GapWidth-1:0] > GapWidth'(UpdateGapMax);
      end
      RegErrStatus, RegIrqEnable: ;
      RegConfig: begin
        field_error_wr0 = write_config.weight == '0;
      end
      RegBuffer: begin
        field_error_wr0 = int'(write_buffer.limit) < LimitMin
            || int'(write_buffer.limit) > LimitMax
            || int'(write_buffer.reserve) < ReserveMin
            || write_buffer.reserve > write_buffer.limit
            || write_buffer.xoff_level >= write_buffer.limit
            || write_buffer.xoff_level >= write_buffer.reserve;
      end
      RegRegion: begin
        field_error_wr0 = write_region.valid
            && (int'(write_region.width) < IndexWidthMin
                || int'(write_region.width) > IndexWidthMax
                || (write_region.base & ~write_mask_wr0) != '0);
      end
      RegSelect: begin
        for (int position = 0; position < 4; position++) begin
          if ((write_data_q[position*8+:8] & SelectSpareMask) != '0) begin
            field_error_wr0 = 1'b1;
          end
        end
      end
      default: writable_wr0 = 1'b0;
    endcase
  end

  // WRITE CHECKS, SECOND CYCLE AND COMMIT
  // The tenant state checks read the live scheduler and key buffer flags in the commit
  // cycle. A flip completing in that cycle counts as done, as the epoch toggles at the
  // same edge as the commit.
  logic                            write_valid_wr1;
  logic                            write_static_error_wr1;
  logic [        Tenants-1:0][1:0] overlap_wr1;
  logic [ReserveSumWidth-1:0]      reserve_sum_wr1;
  logic [ RegionEndWidth-1:0]      region_end_wr1;
  logic [    BudgetWidth-1:0]      reserve_raise_wr1;
  logic [    TenantWidth-1:0]      write_tenant_wr1;
  logic                            flip_now_wr1;
  logic [                1:0]      active_epoch_wr1;  // indexed by a flip done in this cycle
  logic [                1:0]      active_set_error_wr1;
  logic [                1:0]      epoch_busy_error_wr1;
  logic                            reserve_sum_error_wr1;
  logic                            region_end_error_wr1;
  logic                            reserve_busy_error_wr1;
  logic                            reserve_short_error_wr1;
  logic                            write_error_wr1;
  logic                            commit_wr1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_wr1 <= 1'b0;
    end else begin
      write_valid_wr1 <= write_start_wr0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_start_wr0) begin
      write_static_error_wr1 <= write_strobe_q != '1 || !writable_wr0 || field_error_wr0;
      overlap_wr1 <= (write_address_q.name == RegRegion && write_region.valid) ? overlap_wr0 : '0;
      reserve_sum_wr1 <= reserve_sum_wr0;
      region_end_wr1 <= region_end_wr0;
      reserve_raise_wr1 <= reserve_raise_wr0;
    end
  end

  assign write_tenant_wr1 = write_address_q.tenant;
  assign flip_now_wr1 = sched_regs_flip_done[write_tenant_wr1];

  // The flip pulse comes late from the scheduler grant, so the epoch checks are made for
  // both of its values and the pulse only selects.
  always_comb begin
    for (int flip = 0; flip < 2; flip++) begin
      active_epoch_wr1[flip] = regs_active_epoch[write_tenant_wr1] ^ 1'(flip);
      active_set_error_wr1[flip] = write_address_q.name == RegConfig && write_config.enable
          && !regs_epoch_cfg[write_tenant_wr1][active_epoch_wr1[flip]].valid;
      epoch_busy_error_wr1[flip] = 1'b0;
      if (write_address_q.name inside {RegRegion, RegSelect}) begin
        if (write_address_q.epoch == active_epoch_wr1[flip]) begin
          epoch_busy_error_wr1[flip] = regs_tenant_cfg[write_tenant_wr1].enable
              || !kb_regs_empty[write_tenant_wr1];
        end else begin
          epoch_busy_error_wr1[flip] = sched_regs_flip_pending[write_tenant_wr1];
        end
      end
    end
  end

  // The reserve sum and the region end are added in the first cycle and compared in this
  // one, to keep the first cycle short. A width above IndexWidthMax fails in the first
  // cycle, so the region end needs one bit above the index address and no more.
  always_comb begin
    reserve_sum_error_wr1 = write_address_q.name == RegBuffer
        && int'(reserve_sum_wr1) > ReserveSumMax;
    region_end_error_wr1 = write_address_q.name == RegRegion && write_region.valid
        && int'(region_end_wr1) > INDEX_DEPTH;
    reserve_busy_error_wr1 = write_address_q.name == RegBuffer
        && write_buffer.reserve != regs_tenant_cfg[write_tenant_wr1].reserve
        && !kb_regs_empty[write_tenant_wr1];
    // A raise must leave room for the keys that take a shared entry before admission
    // sees the larger reserve. Every held headroom key can convert, one admission a
    // cycle can take an entry for three cycles, and one more can come in the cycle the
    // counts take to arrive here.
    reserve_short_error_wr1 = write_address_q.name == RegBuffer && reserve_raise_wr1 != '0
        && int'(reserve_raise_wr1) + int'(kb_regs_headroom_held) + ReserveRaiseMargin
        > int'(kb_regs_shared_free);
  end

  assign write_error_wr1 = write_static_error_wr1 || reserve_sum_error_wr1 || region_end_error_wr1
      || reserve_busy_error_wr1 || reserve_short_error_wr1 || overlap_wr1 != '0
      || active_set_error_wr1[flip_now_wr1] || epoch_busy_error_wr1[flip_now_wr1];
  assign commit_wr1 = write_valid_wr1 && !write_error_wr1;

  // WRITE RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if (write_valid_wr1) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_error_wr1 ? RespSlverr : RespOkay;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // CONFIGURATION REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_update_gap <= DefaultUpdateGap;
      irq_enable_q <= '0;
      reserve_sum_q <= ReserveSumReset;
    end else if (commit_wr1) begin
      if (write_address_q.name == RegUpdateGap) begin
        regs_update_gap <= write_data_q[GapWidth-1:0];
      end
      if (write_address_q.name == RegIrqEnable) begin
        irq_enable_q <= write_data_q[ErrBits-1:0];
      end
      if (write_address_q.name == RegBuffer) begin
        reserve_sum_q <= reserve_sum_wr1;
      end
    end
  end

  // A committed sum never passes ReserveSumMax, so the key buffer takes the low bits.
  assign regs_kb_reserve_sum = BudgetWidth'(reserve_sum_q);

  for (genvar tenant = 0; tenant < Tenants; tenant++) begin : g_tenant_cfg
    logic commit_tenant_wr1;

    assign commit_tenant_wr1 = commit_wr1 && int'(write_tenant_wr1) == tenant;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_tenant_cfg[tenant].enable <= 1'b0;
        regs_tenant_cfg[tenant].weight <= DefaultWeight;
        regs_tenant_cfg[tenant].limit <= DefaultLimit;
        regs_tenant_cfg[tenant].reserve <= DefaultReserve;
        regs_tenant_cfg[tenant].xoff_level <= DefaultXoffLevel;
      end else if (commit_tenant_wr1 && write_address_q.name == RegConfig) begin
        regs_tenant_cfg[tenant].enable <= write_config.enable;
        regs_tenant_cfg[tenant].weight <= write_config.weight;
      end else if (commit_tenant_wr1 && write_address_q.name == RegBuffer) begin
        regs_tenant_cfg[tenant].limit <= write_buffer.limit;
        regs_tenant_cfg[tenant].reserve <= write_buffer.reserve;
        regs_tenant_cfg[tenant].xoff_level <= write_buffer.xoff_level;
      end
    end

    for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
      logic commit_set_wr1;

      assign commit_set_wr1 = commit_tenant_wr1 && int'(write_address_q.epoch) == epoch;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_epoch_cfg[tenant][epoch] <= '0;
        end else if (commit_set_wr1 && write_address_q.name == RegRegion) begin
          regs_epoch_cfg[tenant][epoch].valid <= write_region.valid;
          regs_epoch_cfg[tenant][epoch].width <= write_region.width;
          regs_epoch_cfg[tenant][epoch].base  <= write_region.base;
        end else if (commit_set_wr1 && write_address_q.name == RegSelect) begin
          for (int position = 0; position < 4; position++) begin
            regs_epoch_cfg[tenant][epoch].position[int'(write_address_q.select_word)*4+position]
                <= write_data_q[position*8+:SelectPositionWidth];
          end
        end
      end
    end
  end

  // EPOCHS AND COMPLETIONS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_active_epoch  <= '0;
      fence_done_count_q <= '0;
      flip_done_count_q  <= '0;
    end else begin
      regs_active_epoch <= regs_active_epoch ^ sched_regs_flip_done;
      for (int tenant = 0; tenant < Tenants; tenant++) begin
        if (sched_regs_fence_done[tenant]) begin
          fence_done_count_q[tenant] <= fence_done_count_q[tenant] + 1'b1;
        end
        if (sched_regs_flip_done[tenant]) begin
          flip_done_count_q[tenant] <= flip_done_count_q[tenant] + 1'b1;
        end
      end
    end
  end

  // EVENT SAMPLING
  logic               lookup_error_event_q;
  logic [ErrBits-1:0] update_error_event_q;
  logic               unused_complete_fields;

  assign unused_complete_fields = ^{bm_complete_rb0.entry, bm_complete_rb0.tenant,
                                    bm_complete_rb0.generation, bm_complete_rb0.source,
                                    bm_complete_rb0.rob_slot, bm_complete_rb0.chain,
                                    bm_complete_rb0.result.pad, bm_complete_rb0.result.source,
                                    bm_complete_rb0.result.tenant,
                                    bm_complete_rb0.result.rule_priority,
                                    bm_complete_rb0.result.rule_index,
                                    bm_complete_rb0.result.action, bm_complete_rb0.result.tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_error_event_q <= 1'b0;
      update_error_event_q <= '0;
    end else begin
      lookup_error_event_q <= bm_complete_rb0.valid && !bm_complete_rb0.recirculate
          && bm_complete_rb0.result.status == StatusError;
      update_error_event_q <= upd_regs_error;
    end
  end

  // ERRORS AND INTERRUPT
  // A new error in the cycle of a clearing write stays set, so no event is lost.
  logic [ErrBits-1:0] err_clear_wr1;
  logic [ErrBits-1:0] err_set;

  assign err_clear_wr1 = (commit_wr1 && write_address_q.name == RegErrStatus)
      ? write_data_q[ErrBits-1:0] : '0;
  assign err_set = update_error_event_q | (ErrBits'(lookup_error_event_q) << ErrLookup);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      irq <= 1'b0;
      update_error_count_q <= '0;
      lookup_error_count_q <= '0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear_wr1) | err_set;
      irq <= |(err_status_q & irq_enable_q);
      if (update_error_event_q != '0 && update_error_count_q != '1) begin
        update_error_count_q <= update_error_count_q + 1'b1;
      end
      if (lookup_error_event_q && lookup_error_count_q != '1) begin
        lookup_error_count_q <= lookup_error_count_q + 1'b1;
      end
    end
  end

  // READ CHANNEL
  logic                                read_busy_q;
  logic                                read_pending_q;
  address_t                            read_address_q;
  logic            [AxilDataWidth-1:0] read_data_rd1;
  logic                                read_error_rd1;
  pac_tenant_cfg_t                     read_tenant_cfg_rd1;
  pac_epoch_cfg_t                      read_epoch_cfg_rd1;
  logic            [  TenantWidth-1:0] read_tenant_rd1;

  assign s_axil_arready = rst_n && !read_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      read_pending_q <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      read_busy_q <= 1'b1;
      read_pending_q <= 1'b1;
    end else begin
      read_pending_q <= 1'b0;
      if (s_axil_rvalid && s_axil_rready) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_address_q <= decode_address(s_axil_araddr);
    end
  end

  // READ MUX
  assign read_tenant_rd1 = read_address_q.tenant;
  assign read_tenant_cfg_rd1 = regs_tenant_cfg[read_tenant_rd1];
  assign read_epoch_cfg_rd1 = regs_epoch_cfg[read_tenant_rd1][read_address_q.epoch];

  // COUNTER READS
  // A LO read takes HI into the shadow of the counter unit in the cycle its response is
  // registered.
  assign regs_counters_tenant_rd1 = read_tenant_rd1;
  assign regs_counters_kind_rd1 = read_address_q.counter;
  assign regs_counters_high_rd1 = read_address_q.name == RegCountHigh;
  assign regs_counters_capture_rd1 = read_pending_q && read_address_q.name == RegCountLow;

  always_comb begin
    read_data_rd1  = '0;
    read_error_rd1 = 1'b0;
    case (read_address_q.name)
      RegId: read_data_rd1 = {IdVersion, IdVariant, IdMagic};
      RegUpdateGap: read_data_rd1 = AxilDataWidth'(regs_update_gap);
      RegErrStatus: read_data_rd1 = AxilDataWidth'(err_status_q);
      RegIrqEnable: read_data_rd1 = AxilDataWidth'(irq_enable_q);
      RegUpdateErrorCount: read_data_rd1 = update_error_count_q;
      RegLookupErrorCount: read_data_rd1 = lookup_error_count_q;
      RegFencePending: read_data_rd1 = AxilDataWidth'(sched_regs_fence_pending);
      RegFlipPending: read_data_rd1 = AxilDataWidth'(sched_regs_flip_pending);
      RegActiveEpoch: read_data_rd1 = AxilDataWidth'(regs_active_epoch);
      RegXoff: read_data_rd1 = AxilDataWidth'(key_xoff);
      RegBucketRows: read_data_rd1 = BUCKET_ROWS;
      RegIndexDepth: read_data_rd1 = INDEX_DEPTH;
      RegConfig: begin
        read_data_rd1 = config_word_t'({
          16'b0, read_tenant_cfg_rd1.weight, 7'b0, read_tenant_cfg_rd1.enable
        });
      end
      RegBuffer: begin
        read_data_rd1 = buffer_word_t'({
          8'b0,
          read_tenant_cfg_rd1.xoff_level,
          read_tenant_cfg_rd1.reserve,
          read_tenant_cfg_rd1.limit
        });
      end
      RegStatus: begin
        read_data_rd1 = AxilDataWidth'({
          regs_active_epoch[read_tenant_rd1],
          sched_regs_flip_pending[read_tenant_rd1],
          sched_regs_fence_pending[read_tenant_rd1]
        });
      end
      RegDoneCount: begin
        read_data_rd1 = {flip_done_count_q[read_tenant_rd1], fence_done_count_q[read_tenant_rd1]};
      end
      RegRegion: begin
        read_data_rd1 = region_word_t'({
          read_epoch_cfg_rd1.valid, 10'b0, read_epoch_cfg_rd1.width, read_epoch_cfg_rd1.base
        });
      end
      RegSelect: begin
        for (int position = 0; position < 4; position++) begin
          read_data_rd1[position*8+:SelectPositionWidth] = read_epoch_cfg_rd1.position[
              int'(read_address_q.select_word)*4+position];
        end
      end
      RegCountLow, RegCountHigh: read_data_rd1 = counters_regs_data_rd1;
      default: read_error_rd1 = 1'b1;
    endcase
  end

  // READ RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RespOkay;
    end else if (read_pending_q) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= read_data_rd1;
      s_axil_rresp  <= read_error_rd1 ? RespSlverr : RespOkay;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
