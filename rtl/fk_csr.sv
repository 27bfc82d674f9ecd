`include "fk_assert.svh"

module fk_csr
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // active settings
    output tenant_cfg_t [NumTenants-1:0] tenant_cfg_o,
    output global_cfg_t                  global_cfg_o,
    input  logic                         apply_allow_i,

    // teardown
    output logic                     teardown_valid_o,
    output tenant_t                  teardown_tenant_o,
    input  logic                     teardown_ready_i,
    input  logic                     teardown_done_i,
    output logic    [NumTenants-1:0] teardown_mask_o,

    // ring registers, kept by fk_cmdq
    output logic          ring_reg_valid_o,
    output ring_reg_req_t ring_reg_o,
    input  logic          ring_reg_rsp_valid_i,
    input  ring_reg_rsp_t ring_reg_rsp_i,

    // status
    input  logic                                          sweep_done_i,
    input  page_counts_t                                  page_counts_i,
    input  logic         [NumTenants-1:0][PageCountW-1:0] tenant_usage_i,
    input  logic         [NumTenants-1:0][PageCountW-1:0] tenant_pinned_i,
    input  err_events_t                                   kvdma_err_i,
    input  err_events_t                                   cmdq_err_i,
    input  err_events_t                                   sched_err_i,
    output logic                                          err_irq_o
);

  localparam int unsigned NumJobSlots = num_job_slots(Build);
  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned CountW = 32;
  localparam int unsigned NumErrBits = 5;
  localparam int unsigned KvBaseLsb = 12;
  localparam int unsigned HdrBaseLsb = 7;
  localparam int unsigned BtBaseLsb = 11;
  localparam int unsigned MaxHeadsValue = 8;

  localparam logic [ApbDataW-1:0] BuildValue = {
    (Build == BUILD_SMALL),
    3'b000,
    4'($clog2(num_seqs(Build))),
    4'b0000,
    4'(num_lanes(Build)),
    8'($clog2(num_pages(Build))),
    8'(NumTenants)
  };

  localparam logic [6:0] TenRingLast = TenCqHeld;

  `FK_ASSERT_INIT(tenants_fit_field, NumTenants <= (1 << TenantW))
  `FK_ASSERT_INIT(tenants_fit_window, NumTenants <= 64)

  // register selection
  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_STATUS,
    SEL_APPLY,
    SEL_KV_BASE_LO,
    SEL_KV_BASE_HI,
    SEL_HDR_BASE_LO,
    SEL_HDR_BASE_HI,
    SEL_BT_BASE_LO,
    SEL_BT_BASE_HI,
    SEL_HEADS,
    SEL_LOW_WATERMARK,
    SEL_HIGH_WATERMARK,
    SEL_VERIFY_WAIT,
    SEL_LOOKUP_RESERVE,
    SEL_TEARDOWN,
    SEL_ERR_STATUS,
    SEL_ERR_ENABLE,
    SEL_MEM_ERR_COUNT,
    SEL_WR_ERR_COUNT,
    SEL_RING_FAULT_COUNT,
    SEL_PKT_ERR_COUNT,
    SEL_DOMAIN_SPLIT,
    SEL_PAGES_FREE,
    SEL_PAGES_REFERENCED,
    SEL_PAGES_EVICTABLE,
    SEL_PAGES_PINNED,
    SEL_WEIGHT,
    SEL_QUOTA,
    SEL_RESERVE,
    SEL_DOMAIN,
    SEL_PIN_BUDGET,
    SEL_JOB_LIMIT,
    SEL_USAGE,
    SEL_PINNED,
    SEL_RING
  } sel_e;

  typedef enum logic [1:0] {
    CNT_MEM_READ = 2'd0,
    CNT_MEM_WRITE = 2'd1,
    CNT_RING_FAULT = 2'd2,
    CNT_PACKET = 2'd3
  } counter_e;

  localparam int unsigned NumCounters = 4;
  localparam int unsigned ErrTeardownDone = 4;

  // settings and state
  tenant_cfg_t [NumTenants-1:0] shadow_q;
  tenant_cfg_t [NumTenants-1:0] active_q;
  logic apply_pending_q;
  logic [HbmAddrW-1:KvBaseLsb] kv_base_q;
  logic [HbmAddrW-1:HdrBaseLsb] hdr_base_q;
  logic [HbmAddrW-1:BtBaseLsb] bt_base_q;
  logic [3:0] heads_q;
  page_count_t low_watermark_q;
  page_count_t high_watermark_q;
  logic [VerifyWaitW-1:0] verify_wait_q;
  logic [4:0] lookup_reserve_q;
  domain_split_t domain_split_q;
  tenant_t teardown_tenant_q;
  logic teardown_busy_q;
  logic teardown_valid_q;
  logic [NumTenants-1:0] teardown_mask_q;
  logic [NumErrBits-1:0] err_status_q;
  logic [NumErrBits-1:0] err_enable_q;
  logic [NumCounters-1:0][CountW-1:0] counter_q;

  // apb transfer
  logic setup;
  logic access;
  sel_e sel_d;
  sel_e sel_q;
  logic [TenantIdxW-1:0] tenant_idx_d;
  logic [TenantIdxW-1:0] tenant_idx_q;
  logic tenant_in_range;
  logic read_only;
  logic bad_value;
  logic refuse;
  logic local_write_q;
  logic ring_wait_q;
  logic ring_valid_q;
  ring_reg_req_t ring_req_q;
  logic pready_q;
  logic pslverr_q;
  logic [ApbDataW-1:0] prdata_q;
  logic [ApbDataW-1:0] read_data;
  logic [6:0] offset;
  logic do_write;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign offset = paddr_i[6:0];

  // address decode
  always_comb begin
    sel_d = SEL_NONE;
    tenant_idx_d = paddr_i[TenantStrideLog2+:TenantIdxW];
    tenant_in_range = (32'(paddr_i[12:TenantStrideLog2]) < NumTenants);
    if (paddr_i[1:0] != 2'b00) begin
      sel_d = SEL_NONE;
    end else if (paddr_i < TenantBase) begin
      unique case (paddr_i)
        RegId: sel_d = SEL_ID;
        RegBuild: sel_d = SEL_BUILD;
        RegStatus: sel_d = SEL_STATUS;
        RegApply: sel_d = SEL_APPLY;
        RegKvBaseLo: sel_d = SEL_KV_BASE_LO;
        RegKvBaseHi: sel_d = SEL_KV_BASE_HI;
        RegHdrBaseLo: sel_d = SEL_HDR_BASE_LO;
        RegHdrBaseHi: sel_d = SEL_HDR_BASE_HI;
        RegBtBaseLo: sel_d = SEL_BT_BASE_LO;
        RegBtBaseHi: sel_d = SEL_BT_BASE_HI;
        RegHeads: sel_d = SEL_HEADS;
        RegLowWatermark: sel_d = SEL_LOW_WATERMARK;
        RegHighWatermark: sel_d = SEL_HIGH_WATERMARK;
        RegVerifyWait: sel_d = SEL_VERIFY_WAIT;
        RegLookupReserve: sel_d = SEL_LOOKUP_RESERVE;
        RegTeardown: sel_d = SEL_TEARDOWN;
        RegErrStatus: sel_d = SEL_ERR_STATUS;
        RegErrEnable: sel_d = SEL_ERR_ENABLE;
        RegMemErrCount: sel_d = SEL_MEM_ERR_COUNT;
        RegWrErrCount: sel_d = SEL_WR_ERR_COUNT;
        RegRingFaultCount: sel_d = SEL_RING_FAULT_COUNT;
        RegPktErrCount: sel_d = SEL_PKT_ERR_COUNT;
        RegDomainSplit: sel_d = SEL_DOMAIN_SPLIT;
        RegPagesFree: sel_d = SEL_PAGES_FREE;
        RegPagesReferenced: sel_d = SEL_PAGES_REFERENCED;
        RegPagesEvictable: sel_d = SEL_PAGES_EVICTABLE;
        RegPagesPinned: sel_d = SEL_PAGES_PINNED;
        default: sel_d = SEL_NONE;
      endcase
    end else if (paddr_i[15:13] == TenantBase[15:13] && tenant_in_range) begin
      unique case (offset)
        TenWeight: sel_d = SEL_WEIGHT;
        TenQuota: sel_d = SEL_QUOTA;
        TenReserve: sel_d = SEL_RESERVE;
        TenDomain: sel_d = SEL_DOMAIN;
        TenPinBudget: sel_d = SEL_PIN_BUDGET;
        TenJobLimit: sel_d = SEL_JOB_LIMIT;
        TenUsage: sel_d = SEL_USAGE;
        TenPinned: sel_d = SEL_PINNED;
        default: sel_d = (offset >= TenRingFirst && offset <= TenRingLast) ? SEL_RING : SEL_NONE;
      endcase
    end
  end

  // access checks
  always_comb begin
    unique case (sel_d)
      SEL_ID, SEL_BUILD, SEL_STATUS, SEL_PAGES_FREE, SEL_PAGES_REFERENCED, SEL_PAGES_EVICTABLE,
          SEL_PAGES_PINNED, SEL_USAGE, SEL_PINNED:
      read_only = 1'b1;
      SEL_RING:
      read_only = (offset == TenSqHead || offset == TenCqTail || offset == TenRingStatus ||
                   offset == TenCqHeld);
      default: read_only = 1'b0;
    endcase

    unique case (sel_d)
      SEL_HEADS: bad_value = (pwdata_i[3:0] == 4'd0) || (32'(pwdata_i[3:0]) > MaxHeadsValue);
      SEL_WEIGHT: bad_value = (pwdata_i[WeightW-1:0] == '0);
      SEL_DOMAIN_SPLIT:
      bad_value = (32'(pwdata_i[DomainSplitW-1:0]) > MaxDomainSplit) ||
          (32'(page_counts_i.free_pages) != num_pages(Build));
      SEL_JOB_LIMIT: bad_value = (32'(pwdata_i[JobSlotW:0]) > NumJobSlots);
      SEL_TEARDOWN:
      bad_value = pwdata_i[8] && (teardown_busy_q || 32'(pwdata_i[TenantW-1:0]) >= NumTenants);
      default: bad_value = 1'b0;
    endcase

    refuse = (sel_d == SEL_NONE) || (pwrite_i && (read_only || bad_value || pstrb_i != 4'hf));
  end

  // read data
  always_comb begin
    read_data = '0;
    unique case (sel_d)
      SEL_ID: read_data = BlockId;
      SEL_BUILD: read_data = BuildValue;
      SEL_STATUS: read_data[2:0] = {teardown_busy_q, apply_pending_q, sweep_done_i};
      SEL_APPLY: read_data[0] = apply_pending_q;
      SEL_KV_BASE_LO: read_data[31:KvBaseLsb] = kv_base_q[31:KvBaseLsb];
      SEL_KV_BASE_HI: read_data[7:0] = kv_base_q[HbmAddrW-1:32];
      SEL_HDR_BASE_LO: read_data[31:HdrBaseLsb] = hdr_base_q[31:HdrBaseLsb];
      SEL_HDR_BASE_HI: read_data[7:0] = hdr_base_q[HbmAddrW-1:32];
      SEL_BT_BASE_LO: read_data[31:BtBaseLsb] = bt_base_q[31:BtBaseLsb];
      SEL_BT_BASE_HI: read_data[7:0] = bt_base_q[HbmAddrW-1:32];
      SEL_HEADS: read_data[3:0] = heads_q;
      SEL_LOW_WATERMARK: read_data[PageCountW-1:0] = low_watermark_q;
      SEL_HIGH_WATERMARK: read_data[PageCountW-1:0] = high_watermark_q;
      SEL_VERIFY_WAIT: read_data[VerifyWaitW-1:0] = verify_wait_q;
      SEL_LOOKUP_RESERVE: read_data[4:0] = lookup_reserve_q;
      SEL_TEARDOWN: begin
        read_data[TenantW-1:0] = teardown_tenant_q;
        read_data[8] = teardown_busy_q;
      end
      SEL_ERR_STATUS: read_data[NumErrBits-1:0] = err_status_q;
      SEL_ERR_ENABLE: read_data[NumErrBits-1:0] = err_enable_q;
      SEL_MEM_ERR_COUNT: read_data = counter_q[CNT_MEM_READ];
      SEL_WR_ERR_COUNT: read_data = counter_q[CNT_MEM_WRITE];
      SEL_RING_FAULT_COUNT: read_data = counter_q[CNT_RING_FAULT];
      SEL_PKT_ERR_COUNT: read_data = counter_q[CNT_PACKET];
      SEL_DOMAIN_SPLIT: read_data[DomainSplitW-1:0] = domain_split_q;
      SEL_PAGES_FREE: read_data[PageCountW-1:0] = page_counts_i.free_pages;
      SEL_PAGES_REFERENCED: read_data[PageCountW-1:0] = page_counts_i.referenced;
      SEL_PAGES_EVICTABLE: read_data[PageCountW-1:0] = page_counts_i.evictable;
      SEL_PAGES_PINNED: read_data[PageCountW-1:0] = page_counts_i.pinned;
      SEL_WEIGHT: read_data[WeightW-1:0] = shadow_q[tenant_idx_d].weight;
      SEL_QUOTA: read_data[PageCountW-1:0] = shadow_q[tenant_idx_d].quota;
      SEL_RESERVE: read_data[PageCountW-1:0] = shadow_q[tenant_idx_d].reserve;
      SEL_DOMAIN: read_data[DomainW-1:0] = shadow_q[tenant_idx_d].domain;
      SEL_PIN_BUDGET: read_data[PageCountW-1:0] = shadow_q[tenant_idx_d].pin_budget;
      SEL_JOB_LIMIT: read_data[JobSlotW:0] = shadow_q[tenant_idx_d].job_limit;
      SEL_USAGE: read_data[PageCountW-1:0] = tenant_usage_i[tenant_idx_d];
      SEL_PINNED: read_data[PageCountW-1:0] = tenant_pinned_i[tenant_idx_d];
      default: read_data = '0;
    endcase
  end

  // apb response
  // read data and the response are formed in the setup phase and registered, so local
  // registers answer in the first access cycle from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= SEL_NONE;
      tenant_idx_q <= '0;
      local_write_q <= 1'b0;
      ring_wait_q <= 1'b0;
      ring_valid_q <= 1'b0;
      ring_req_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      local_write_q <= 1'b0;
      ring_valid_q <= 1'b0;
      pready_q <= 1'b0;
      if (setup) begin
        sel_q <= sel_d;
        tenant_idx_q <= tenant_idx_d;
        if (sel_d == SEL_RING && !refuse) begin
          ring_wait_q <= 1'b1;
          ring_valid_q <= 1'b1;
          ring_req_q.tenant <= tenant_t'(tenant_idx_d);
          ring_req_q.offset <= offset;
          ring_req_q.write <= pwrite_i;
          ring_req_q.wdata <= pwdata_i;
          pslverr_q <= 1'b0;
          prdata_q <= '0;
        end else begin
          pready_q <= 1'b1;
          pslverr_q <= refuse;
          prdata_q <= (refuse || pwrite_i) ? '0 : read_data;
          local_write_q <= pwrite_i && !refuse;
        end
      end else if (ring_wait_q && ring_reg_rsp_valid_i) begin
        ring_wait_q <= 1'b0;
        pready_q <= 1'b1;
        pslverr_q <= ring_reg_rsp_i.error;
        prdata_q <= ring_reg_rsp_i.error ? '0 : ring_reg_rsp_i.rdata;
      end
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;
  assign ring_reg_valid_o = ring_valid_q;
  assign ring_reg_o = ring_req_q;

  assign do_write = local_write_q && access;

  // shadow and active settings
  logic apply_now;
  assign apply_now = apply_pending_q && apply_allow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTenants; t++) begin
        shadow_q[t] <= '{
            weight: weight_t'(1),
            quota: '0,
            reserve: '0,
            domain: domain_t'(t),
            pin_budget: '0,
            job_limit: '0
        };
        active_q[t] <= '{
            weight: weight_t'(1),
            quota: '0,
            reserve: '0,
            domain: domain_t'(t),
            pin_budget: '0,
            job_limit: '0
        };
      end
      apply_pending_q <= 1'b0;
    end else begin
      if (apply_now) begin
        active_q <= shadow_q;
      end
      for (int t = 0; t < NumTenants; t++) begin
        if (do_write && 32'(tenant_idx_q) == t) begin
          unique case (sel_q)
            SEL_WEIGHT: shadow_q[t].weight <= pwdata_i[WeightW-1:0];
            SEL_QUOTA: shadow_q[t].quota <= pwdata_i[PageCountW-1:0];
            SEL_RESERVE: shadow_q[t].reserve <= pwdata_i[PageCountW-1:0];
            SEL_DOMAIN: shadow_q[t].domain <= pwdata_i[DomainW-1:0];
            SEL_PIN_BUDGET: shadow_q[t].pin_budget <= pwdata_i[PageCountW-1:0];
            SEL_JOB_LIMIT: shadow_q[t].job_limit <= pwdata_i[JobSlotW:0];
            default: ;
          endcase
        end
      end
      if (apply_now) begin
        apply_pending_q <= 1'b0;
      end else if (do_write && sel_q == SEL_APPLY && pwdata_i[0]) begin
        apply_pending_q <= 1'b1;
      end
    end
  end

  assign tenant_cfg_o = active_q;

  // global settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kv_base_q <= '0;
      hdr_base_q <= '0;
      bt_base_q <= '0;
      heads_q <= 4'd1;
      low_watermark_q <= page_count_t'(64);
      high_watermark_q <= page_count_t'(128);
      verify_wait_q <= VerifyWaitW'(256);
      lookup_reserve_q <= 5'd16;
      domain_split_q <= '0;
      err_enable_q <= '0;
    end else if (do_write) begin
      unique case (sel_q)
        SEL_KV_BASE_LO: kv_base_q[31:KvBaseLsb] <= pwdata_i[31:KvBaseLsb];
        SEL_KV_BASE_HI: kv_base_q[HbmAddrW-1:32] <= pwdata_i[HbmAddrW-33:0];
        SEL_HDR_BASE_LO: hdr_base_q[31:HdrBaseLsb] <= pwdata_i[31:HdrBaseLsb];
        SEL_HDR_BASE_HI: hdr_base_q[HbmAddrW-1:32] <= pwdata_i[HbmAddrW-33:0];
        SEL_BT_BASE_LO: bt_base_q[31:BtBaseLsb] <= pwdata_i[31:BtBaseLsb];
        SEL_BT_BASE_HI: bt_base_q[HbmAddrW-1:32] <= pwdata_i[HbmAddrW-33:0];
        SEL_HEADS: heads_q <= pwdata_i[3:0];
        SEL_LOW_WATERMARK: low_watermark_q <= pwdata_i[PageCountW-1:0];
        SEL_HIGH_WATERMARK: high_watermark_q <= pwdata_i[PageCountW-1:0];
        SEL_VERIFY_WAIT: verify_wait_q <= pwdata_i[VerifyWaitW-1:0];
        SEL_LOOKUP_RESERVE: lookup_reserve_q <= pwdata_i[4:0];
        SEL_DOMAIN_SPLIT: domain_split_q <= pwdata_i[DomainSplitW-1:0];
        SEL_ERR_ENABLE: err_enable_q <= pwdata_i[NumErrBits-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    global_cfg_o = '{
        kv_base: {kv_base_q, KvBaseLsb'(0)},
        hdr_base: {hdr_base_q, HdrBaseLsb'(0)},
        bt_base: {bt_base_q, BtBaseLsb'(0)},
        heads: heads_q,
        low_watermark: low_watermark_q,
        high_watermark: high_watermark_q,
        verify_wait: verify_wait_q,
        lookup_reserve: lookup_reserve_q,
        domain_split: domain_split_q
    };
  end

  // teardown
  logic teardown_start;
  assign teardown_start = do_write && sel_q == SEL_TEARDOWN && pwdata_i[8];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_tenant_q <= '0;
      teardown_busy_q   <= 1'b0;
      teardown_valid_q  <= 1'b0;
      teardown_mask_q   <= '0;
    end else begin
      if (teardown_start) begin
        teardown_tenant_q <= pwdata_i[TenantW-1:0];
        teardown_busy_q   <= 1'b1;
        teardown_valid_q  <= 1'b1;
        teardown_mask_q   <= NumTenants'(1) << pwdata_i[TenantIdxW-1:0];
      end else begin
        if (teardown_valid_q && teardown_ready_i) begin
          teardown_valid_q <= 1'b0;
        end
        if (teardown_done_i) begin
          teardown_busy_q <= 1'b0;
          teardown_mask_q <= '0;
        end
      end
    end
  end

  assign teardown_valid_o  = teardown_valid_q;
  assign teardown_tenant_o = teardown_tenant_q;
  assign teardown_mask_o   = teardown_mask_q;

  // error status and counters
  logic [NumCounters-1:0][ErrorSumW-1:0] event_count;
  logic [NumErrBits-1:0] err_events;
  logic [NumErrBits-1:0] err_clear;

  always_comb begin
    event_count[CNT_MEM_READ] = ErrorSumW'(kvdma_err_i.mem_read_error)
        + ErrorSumW'(cmdq_err_i.mem_read_error) + ErrorSumW'(sched_err_i.mem_read_error);
    event_count[CNT_MEM_WRITE] = ErrorSumW'(kvdma_err_i.mem_write_error)
        + ErrorSumW'(cmdq_err_i.mem_write_error) + ErrorSumW'(sched_err_i.mem_write_error);
    event_count[CNT_RING_FAULT] = ErrorSumW'(kvdma_err_i.ring_fault)
        + ErrorSumW'(cmdq_err_i.ring_fault) + ErrorSumW'(sched_err_i.ring_fault);
    event_count[CNT_PACKET] = ErrorSumW'(kvdma_err_i.packet_error)
        + ErrorSumW'(cmdq_err_i.packet_error) + ErrorSumW'(sched_err_i.packet_error);
    for (int i = 0; i < NumCounters; i++) begin
      err_events[i] = (event_count[i] != '0);
    end
    err_events[ErrTeardownDone] = teardown_done_i;
    err_clear = (do_write && sel_q == SEL_ERR_STATUS) ? pwdata_i[NumErrBits-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_events;
    end
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    logic clear;
    logic [CountW:0] sum;

    assign clear = do_write && (
        (i == CNT_MEM_READ && sel_q == SEL_MEM_ERR_COUNT) ||
        (i == CNT_MEM_WRITE && sel_q == SEL_WR_ERR_COUNT) ||
        (i == CNT_RING_FAULT && sel_q == SEL_RING_FAULT_COUNT) ||
        (i == CNT_PACKET && sel_q == SEL_PKT_ERR_COUNT));
    assign sum = {1'b0, counter_q[i]} + (CountW + 1)'(event_count[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[i] <= '0;
      end else if (clear) begin
        counter_q[i] <= CountW'(event_count[i]);
      end else if (sum[CountW]) begin
        counter_q[i] <= '1;
      end else begin
        counter_q[i] <= sum[CountW-1:0];
      end
    end
  end

  assign err_irq_o = |(err_status_q & err_enable_q);

  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // apb protocol
  `FK_ASSERT(apb_enable_needs_sel, penable_i |-> psel_i)
  `FK_ASSERT(apb_setup_then_access, setup |=> access)
  `FK_ASSERT_HANDSHAKE(apb_request, psel_i, penable_i && pready_o, {paddr_i, pwrite_i, pwdata_i,
                                                                    pstrb_i})
  `FK_ASSERT_KNOWN(apb_sel_known, psel_i)
  `FK_ASSERT_KNOWN(apb_ready_known, pready_o)
  `FK_ASSERT(apb_no_ready_in_setup, setup |-> !pready_o)

  // ring window
  `FK_ASSERT(ring_rsp_expected, ring_reg_rsp_valid_i |-> ring_wait_q && !ring_valid_q)
  `FK_ASSERT(ring_one_access, ring_valid_q |-> ring_wait_q)
  `FK_ASSERT_KNOWN(ring_rsp_valid_known, ring_reg_rsp_valid_i)

  // teardown
  `FK_ASSERT(teardown_done_when_busy, teardown_done_i |-> teardown_busy_q && !teardown_valid_q)
  `FK_ASSERT(teardown_mask_onehot, $onehot0(teardown_mask_q))
  `FK_ASSERT(teardown_mask_busy, (teardown_mask_q != '0) == teardown_busy_q)
  `FK_ASSERT_KNOWN(teardown_ready_known, teardown_ready_i)
  `FK_ASSERT_KNOWN(teardown_done_known, teardown_done_i)
  `FK_ASSERT_KNOWN(apply_allow_known, apply_allow_i)

endmodule
