`include "fk_assert.svh"

module fk_cmdq_ring
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned IdxW = 12,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned UsedW = IdxW + 1,
    localparam int unsigned TenantIds = 2 ** TenantCmdIdW,
    localparam int unsigned HeldW = TenantCmdIdW + 1,
    localparam int unsigned BaseW = HostAddrW - 6,
    localparam int unsigned QueueDepth = 4,
    localparam int unsigned QueueW = $clog2(QueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           ring_reg_valid_i,
    input  ring_reg_req_t                  ring_reg_i,
    output logic                           ring_reg_rsp_valid_o,
    output ring_reg_rsp_t                  ring_reg_rsp_o,
    output logic          [NumTenants-1:0] irq_o,
    input  logic          [NumTenants-1:0] teardown_mask_i,

    // counter events, at most one tenant each
    input logic                  fetch_issue_i,
    input logic [TenantIdxW-1:0] fetch_tenant_i,
    input logic                  land_ok_i,
    input logic                  land_fault_i,
    input logic                  land_drop_i,
    input logic [TenantIdxW-1:0] land_tenant_i,
    input logic                  disp_done_i,
    input logic [TenantIdxW-1:0] disp_tenant_i,
    input logic                  cpl_hold_i,
    input logic                  cpl_alloc_i,
    input logic [TenantIdxW-1:0] cpl_tenant_i,
    input logic                  replay_i,
    input logic [TenantIdxW-1:0] replay_tenant_i,
    input logic                  b_done_i,
    input logic                  b_error_i,
    input logic [TenantIdxW-1:0] b_tenant_i,

    output logic [NumTenants-1:0][BaseW-1:0] sq_base_o,
    output logic [NumTenants-1:0][BaseW-1:0] cq_base_o,
    output logic [NumTenants-1:0][ IdxW-1:0] cq_alloc_o,
    output logic [NumTenants-1:0]            phase_o,
    output logic [NumTenants-1:0]            fault_o,
    output logic [NumTenants-1:0]            can_fetch_o,
    output logic [NumTenants-1:0][ IdxW-1:0] fetch_index_o,
    output logic [NumTenants-1:0][QueueW-1:0] land_slot_o,
    output logic [NumTenants-1:0][QueueW-1:0] start_slot_o,
    output logic [NumTenants-1:0]            pending_o,
    output logic [NumTenants-1:0]            hold_o,
    output logic [NumTenants-1:0]            held_o
);

  localparam logic [3:0] MinRingLog2 = 4'd2;
  localparam logic [3:0] MaxRingLog2 = 4'd12;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [UsedW-1:0] used_t;
  typedef logic [HeldW-1:0] held_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  function automatic idx_t ring_mask(logic [3:0] size_log2);
    return ~(idx_t'('1) << size_log2);
  endfunction

  // ring registers
  logic [BaseW-1:0] sq_base_q[NumTenants];
  logic [BaseW-1:0] cq_base_q[NumTenants];
  logic [3:0] size_q[NumTenants];
  idx_t sq_tail_q[NumTenants];
  idx_t sq_head_q[NumTenants];
  idx_t cq_head_q[NumTenants];
  idx_t cq_tail_q[NumTenants];
  idx_t cq_alloc_q[NumTenants];
  logic phase_q[NumTenants];
  logic irq_en_q[NumTenants];
  logic [NumTenants-1:0] fault_q;
  logic [NumTenants-1:0] hold_q;
  held_t held_q[NumTenants];
  used_t used_q[NumTenants];
  used_t inflight_q[NumTenants];
  // descriptors read ahead: reads outstanding, then landed and waiting to start
  logic [QueueW:0] reading_q[NumTenants];
  logic [QueueW:0] queued_q[NumTenants];
  logic [QueueW-1:0] start_slot_q[NumTenants];
  logic [NumTenants-1:0] idle;
  logic [NumTenants-1:0] base_writable;

  // a faulted ring fetches nothing more, so it is idle once its fetched commands are done
  for (genvar t = 0; t < NumTenants; t++) begin : g_status
    assign idle[t] = (inflight_q[t] == '0) && ((sq_head_q[t] == sq_tail_q[t]) || fault_q[t]);
    assign base_writable[t] = idle[t];
  end

  // ring register access
  logic reg_write;
  tenant_idx_t reg_tenant;
  logic reg_error;
  logic [ApbDataW-1:0] reg_rdata;
  logic size_write;
  logic cq_head_write;
  idx_t cq_head_delta;
  logic size_too_small;
  idx_t reg_mask;
  idx_t new_index;
  logic [3:0] new_size;

  assign reg_write  = ring_reg_valid_i && ring_reg_i.write;
  assign reg_tenant = tenant_idx_t'(ring_reg_i.tenant);
  assign reg_mask   = ring_mask(size_q[reg_tenant]);
  assign new_index  = idx_t'(ring_reg_i.wdata);
  assign new_size   = ring_reg_i.wdata[3:0];

  always_comb begin
    reg_error = 1'b0;
    reg_rdata = '0;
    size_write = 1'b0;
    cq_head_write = 1'b0;
    cq_head_delta = (new_index - cq_head_q[reg_tenant]) & reg_mask;
    size_too_small = used_t'(held_q[reg_tenant]) >= (used_t'(1) << new_size);
    unique case (ring_reg_i.offset)
      TenSqBaseLo: begin
        reg_rdata = {sq_base_q[reg_tenant][25:0], 6'b0};
        reg_error = ring_reg_i.write && !base_writable[reg_tenant];
      end
      TenSqBaseHi: begin
        reg_rdata = sq_base_q[reg_tenant][BaseW-1:26];
        reg_error = ring_reg_i.write && !base_writable[reg_tenant];
      end
      TenCqBaseLo: begin
        reg_rdata = {cq_base_q[reg_tenant][25:0], 6'b0};
        reg_error = ring_reg_i.write && !base_writable[reg_tenant];
      end
      TenCqBaseHi: begin
        reg_rdata = cq_base_q[reg_tenant][BaseW-1:26];
        reg_error = ring_reg_i.write && !base_writable[reg_tenant];
      end
      TenRingSize: begin
        reg_rdata = ApbDataW'(size_q[reg_tenant]);
        reg_error = ring_reg_i.write && (!base_writable[reg_tenant] ||
            (new_size < MinRingLog2) || (new_size > MaxRingLog2) || size_too_small);
        size_write = reg_write && !reg_error;
      end
      TenSqTail: begin
        reg_rdata = ApbDataW'(sq_tail_q[reg_tenant]);
        reg_error = ring_reg_i.write && ((ring_reg_i.wdata[15:0] > 16'(reg_mask)) ||
            (((new_index - sq_head_q[reg_tenant]) & reg_mask) <
             ((sq_tail_q[reg_tenant] - sq_head_q[reg_tenant]) & reg_mask)));
      end
      TenSqHead: begin
        reg_rdata = ApbDataW'(sq_head_q[reg_tenant]);
        reg_error = ring_reg_i.write;
      end
      // entries found by their phase bit may be consumed before their write response
      TenCqHead: begin
        reg_rdata = ApbDataW'(cq_head_q[reg_tenant]);
        reg_error = ring_reg_i.write && ((ring_reg_i.wdata[15:0] > 16'(reg_mask)) ||
            (cq_head_delta > ((cq_alloc_q[reg_tenant] - cq_head_q[reg_tenant]) & reg_mask)));
        cq_head_write = reg_write && !reg_error;
      end
      TenCqTail: begin
        reg_rdata = ApbDataW'(cq_tail_q[reg_tenant]);
        reg_error = ring_reg_i.write;
      end
      TenIrq: begin
        reg_rdata = ApbDataW'(irq_en_q[reg_tenant]);
      end
      TenRingStatus: begin
        reg_rdata = ApbDataW'({
          hold_q[reg_tenant], teardown_mask_i[reg_tenant], fault_q[reg_tenant], idle[reg_tenant]
        });
        reg_error = ring_reg_i.write;
      end
      TenCqHeld: begin
        reg_rdata = ApbDataW'(held_q[reg_tenant]);
        reg_error = ring_reg_i.write;
      end
      default: begin
        reg_error = 1'b1;
      end
    endcase
    if (reg_error) begin
      reg_rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_reg_rsp_valid_o <= 1'b0;
      ring_reg_rsp_o <= '0;
    end else begin
      ring_reg_rsp_valid_o <= ring_reg_valid_i;
      if (ring_reg_valid_i) begin
        ring_reg_rsp_o.rdata <= reg_rdata;
        ring_reg_rsp_o.error <= reg_error;
      end
    end
  end

  // per-tenant ring state
  for (genvar t = 0; t < NumTenants; t++) begin : g_ring
    logic here;
    logic fetch_here;
    logic land_here;
    logic fault_here;
    logic drop_here;
    logic hold_here;
    logic b_here;
    logic berr_here;
    logic b_held_here;
    logic b_ok_here;
    logic alloc_here;
    logic replay_here;
    logic start_here;
    idx_t tail_ahead;
    idx_t alloc_ahead;

    assign here = reg_write && !reg_error && (reg_tenant == tenant_idx_t'(t));
    assign fetch_here = fetch_issue_i && (fetch_tenant_i == tenant_idx_t'(t));
    assign land_here = land_ok_i && (land_tenant_i == tenant_idx_t'(t));
    assign fault_here = land_fault_i && (land_tenant_i == tenant_idx_t'(t));
    assign drop_here = land_drop_i && (land_tenant_i == tenant_idx_t'(t));
    assign hold_here = cpl_hold_i && (cpl_tenant_i == tenant_idx_t'(t));
    assign alloc_here = cpl_alloc_i && (cpl_tenant_i == tenant_idx_t'(t));
    assign replay_here = replay_i && (replay_tenant_i == tenant_idx_t'(t));
    assign b_here = b_done_i && (b_tenant_i == tenant_idx_t'(t));
    assign berr_here = b_here && b_error_i;
    assign b_held_here = b_here && (b_error_i || hold_q[t]);
    assign b_ok_here = b_here && !b_held_here;
    assign start_here = disp_done_i && (disp_tenant_i == tenant_idx_t'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_base_q[t] <= '0;
        cq_base_q[t] <= '0;
        size_q[t] <= MinRingLog2;
        sq_tail_q[t] <= '0;
        sq_head_q[t] <= '0;
        cq_head_q[t] <= '0;
        cq_tail_q[t] <= '0;
        cq_alloc_q[t] <= '0;
        phase_q[t] <= 1'b1;
        irq_en_q[t] <= 1'b0;
        fault_q[t] <= 1'b0;
        hold_q[t] <= 1'b0;
        held_q[t] <= '0;
        used_q[t] <= '0;
        inflight_q[t] <= '0;
        reading_q[t] <= '0;
        queued_q[t] <= '0;
        start_slot_q[t] <= '0;
      end else begin
        // software
        if (here) begin
          unique case (ring_reg_i.offset)
            TenSqBaseLo: sq_base_q[t][25:0] <= ring_reg_i.wdata[31:6];
            TenSqBaseHi: sq_base_q[t][BaseW-1:26] <= ring_reg_i.wdata;
            TenCqBaseLo: cq_base_q[t][25:0] <= ring_reg_i.wdata[31:6];
            TenCqBaseHi: cq_base_q[t][BaseW-1:26] <= ring_reg_i.wdata;
            TenSqTail: sq_tail_q[t] <= new_index;
            TenCqHead: cq_head_q[t] <= new_index;
            TenIrq: irq_en_q[t] <= ring_reg_i.wdata[0];
            default: ;
          endcase
        end

        // descriptors
        reading_q[t] <= reading_q[t] + (QueueW + 1)'(fetch_here) -
            (QueueW + 1)'(land_here || fault_here || drop_here);
        queued_q[t] <= queued_q[t] + (QueueW + 1)'(land_here) - (QueueW + 1)'(start_here);
        if (land_here) begin
          sq_head_q[t] <= (sq_head_q[t] + 1'b1) & ring_mask(size_q[t]);
        end
        if (fault_here) begin
          fault_q[t] <= 1'b1;
        end
        if (start_here) begin
          start_slot_q[t] <= start_slot_q[t] + 1'b1;
        end

        // completions
        if (alloc_here) begin
          cq_alloc_q[t] <= (cq_alloc_q[t] + 1'b1) & ring_mask(size_q[t]);
          if (cq_alloc_q[t] == ring_mask(size_q[t])) begin
            phase_q[t] <= !phase_q[t];
          end
        end
        if (b_ok_here) begin
          cq_tail_q[t] <= (cq_tail_q[t] + 1'b1) & ring_mask(size_q[t]);
        end

        // a failed completion write holds this and every later completion of the tenant
        if (berr_here) begin
          fault_q[t] <= 1'b1;
          hold_q[t]  <= 1'b1;
        end
        // a held completion and the response of an earlier one can arrive in one cycle
        held_q[t] <= held_q[t] + held_t'(hold_here) + held_t'(b_held_here) - held_t'(replay_here);

        // used counts slots still to be written plus written slots not yet consumed
        used_q[t] <= used_q[t] + used_t'(fetch_here) - used_t'(fault_here || drop_here) -
            ((here && cq_head_write) ? used_t'(cq_head_delta) : '0);
        inflight_q[t] <= inflight_q[t] + used_t'(fetch_here) + used_t'(replay_here) -
            used_t'(fault_here || drop_here) - used_t'(b_here) - used_t'(hold_here);

        // a new ring size starts both rings afresh, with slots kept for the held completions
        if (here && size_write) begin
          size_q[t] <= new_size;
          sq_tail_q[t] <= '0;
          sq_head_q[t] <= '0;
          cq_head_q[t] <= '0;
          cq_tail_q[t] <= '0;
          cq_alloc_q[t] <= '0;
          phase_q[t] <= 1'b1;
          fault_q[t] <= 1'b0;
          hold_q[t] <= 1'b0;
          used_q[t] <= used_t'(held_q[t]);
        end
      end
    end

    assign tail_ahead  = (cq_tail_q[t] - cq_head_q[t]) & ring_mask(size_q[t]);
    assign alloc_ahead = (cq_alloc_q[t] - cq_head_q[t]) & ring_mask(size_q[t]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        irq_o[t] <= 1'b0;
      end else begin
        irq_o[t] <= irq_en_q[t] && (tail_ahead != '0) && (tail_ahead <= alloc_ahead);
      end
    end

    `FK_ASSERT(land_expected, (land_here || fault_here || drop_here) |-> reading_q[t] != '0)
    `FK_ASSERT(start_expected, start_here |-> queued_q[t] != '0)
    `FK_ASSERT(used_covers_written, used_q[t] >= used_t'(alloc_ahead))
    `FK_ASSERT(used_below_ring, used_q[t] < (UsedW)'(1 << size_q[t]))
    `FK_ASSERT(no_replay_in_hold, hold_q[t] |-> !replay_here)
    `FK_ASSERT(ids_of_tenant, (inflight_q[t] + used_t'(held_q[t])) <= used_t'(TenantIds))
    `FK_ASSERT(held_after_fault, hold_q[t] |-> fault_q[t])
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_out
    assign sq_base_o[t] = sq_base_q[t];
    assign cq_base_o[t] = cq_base_q[t];
    assign cq_alloc_o[t] = cq_alloc_q[t];
    assign phase_o[t] = phase_q[t];
  end

  assign fault_o = fault_q;
  for (genvar t = 0; t < NumTenants; t++) begin : g_queue
    idx_t waiting;

    // descriptors already being read count against the ring and the queue alike
    assign waiting = (sq_tail_q[t] - sq_head_q[t]) & ring_mask(size_q[t]);
    // A read takes one of the tenant's command ids ahead of the command's start, so every
    // fetched command can start and a faulted ring can still become idle with its ids held.
    assign can_fetch_o[t] = !fault_q[t] && (used_q[t] < used_t'(ring_mask(size_q[t]))) &&
        (used_t'(waiting) > used_t'(reading_q[t])) &&
        ((reading_q[t] + queued_q[t]) < (QueueW + 1)'(QueueDepth)) &&
        ((inflight_q[t] + used_t'(held_q[t])) < used_t'(TenantIds));
    assign fetch_index_o[t] = (sq_head_q[t] + idx_t'(reading_q[t])) & ring_mask(size_q[t]);
    assign land_slot_o[t] = start_slot_q[t] + QueueW'(queued_q[t]);
    assign start_slot_o[t] = start_slot_q[t];
    assign pending_o[t] = queued_q[t] != '0;

    `FK_ASSERT(queue_in_range, (reading_q[t] + queued_q[t]) <= (QueueW + 1)'(QueueDepth))
    `FK_ASSERT(reads_counted, inflight_q[t] >= used_t'(reading_q[t]) + used_t'(queued_q[t]))
  end
  assign hold_o = hold_q;

  for (genvar t = 0; t < NumTenants; t++) begin : g_held
    assign held_o[t] = held_q[t] != '0;
  end

endmodule
