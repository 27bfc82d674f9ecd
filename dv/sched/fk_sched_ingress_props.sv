`include "fk_assert.svh"

// A q_in header is decided in the cycle before it is taken, so the header rules and the credit
// that admit it are those of that cycle. The parser takes it in the next cycle, and only a
// teardown started in between takes its slot away.
module fk_sched_ingress_props
  import fk_pkg::*;
  import fk_sched_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned StallBound = 4,
    // every tenant's job count is checked, or only that of watched_i
    parameter bit AllTenants = 1'b1,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned NumJobSlots = num_job_slots(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned SlotIdxW = $clog2(NumJobSlots),
    localparam int unsigned CountW = JobSlotW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // settings
    input logic        [           3:0] heads_i,
    input logic        [NumTenants-1:0] teardown_mask_i,
    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,

    // q_in
    input logic                   q_in_tvalid_i,
    input logic                   q_in_tready_i,
    input logic [StreamDataW-1:0] q_in_tdata_i,
    input logic                   q_in_tlast_i,

    // downstream handshakes
    input logic qbuf_wr_ready_i,
    input logic fill_ready_i,
    input logic append_ready_i,
    input logic err_ready_i,
    input logic check_valid_i,
    input logic check_ready_i,
    input logic check_rsp_valid_i,

    // parser side of the input buffer
    input logic                   parser_idle_i,
    input logic                   in_valid_i,
    input logic                   in_ready_i,
    input logic [StreamDataW-1:0] in_data_i,
    input logic                   in_last_i,

    // job slots
    input logic                         alloc_valid_i,
    input job_slot_t                    alloc_slot_i,
    input job_hdr_t                     alloc_hdr_i,
    input logic                         free_valid_i,
    input slot_state_e                  slot_state_i [NumJobSlots],
    input job_hdr_t                     slot_hdr_i   [NumJobSlots],
    input logic        [    CountW-1:0] job_count_i  [ NumTenants],
    input logic        [NumTenants-1:0] credit_i,
    input logic        [TenantIdxW-1:0] watched_i
);

  typedef logic [CountW-1:0] count_t;

  function automatic logic rules_pass(q_hdr_t hdr, logic last, logic [3:0] heads,
                                      logic [NumTenants-1:0] teardown);
    return (header_refusal(hdr, last, heads, teardown[hdr.tenant[TenantIdxW-1:0]], NumTenants,
                           NumSeqs) == ST_OK) && (header_range(hdr) == ST_OK);
  endfunction

  // the fields that the parser reads
  function automatic q_hdr_t header_fields(logic [StreamDataW-1:0] beat);
    q_hdr_t hdr;
    hdr = q_hdr_t'(beat);
    hdr.reserved = '0;
    return hdr;
  endfunction

  // settings of the cycle before, sampled in reset too
  logic [3:0] heads_before_q;
  logic [NumTenants-1:0] teardown_before_q;

  always_ff @(posedge clk_i) begin
    heads_before_q <= heads_i;
    teardown_before_q <= teardown_mask_i;
  end

  // q_in headers
  q_hdr_t q_hdr;
  logic [TenantIdxW-1:0] q_tenant;
  logic take;
  logic header_take;
  logic allowed_before;
  logic at_header_q;

  assign q_hdr = header_fields(q_in_tdata_i);
  assign q_tenant = q_hdr.tenant[TenantIdxW-1:0];
  assign take = q_in_tvalid_i && q_in_tready_i;
  assign header_take = take && at_header_q;
  assign allowed_before = rules_pass(q_hdr, q_in_tlast_i, heads_before_q, teardown_before_q);

  // the header taken in the cycle before, and whether its decision gave it a slot
  logic   taken_q;
  logic   granted_q;
  q_hdr_t taken_hdr_q;
  logic   taken_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_header_q <= 1'b1;
      taken_q <= 1'b0;
      granted_q <= 1'b0;
    end else begin
      if (take) begin
        at_header_q <= q_in_tlast_i;
      end
      taken_q   <= header_take;
      granted_q <= header_take && allowed_before;
    end
  end

  always_ff @(posedge clk_i) begin
    taken_hdr_q  <= q_hdr;
    taken_last_q <= q_in_tlast_i;
  end

  q_hdr_t in_hdr;
  logic   parser_takes;
  logic   parsed_taken;
  logic   allowed_now;

  assign in_hdr = header_fields(in_data_i);
  assign parser_takes = parser_idle_i && in_valid_i && in_ready_i;
  assign parsed_taken = parser_takes && (in_hdr == taken_hdr_q) && (in_last_i == taken_last_q);
  assign allowed_now = rules_pass(in_hdr, in_last_i, heads_i, teardown_mask_i);

  // Job counts against the limits, for one tenant t per block. The count an allocation makes is
  // bounded by the limit of the cycle before its header was taken, two cycles before the
  // allocation. held is the count in the cycle of the last lowered limit.
  localparam int unsigned Checked = AllTenants ? NumTenants : 1;

  logic [SlotIdxW-1:0] alloc_idx;
  logic [TenantIdxW-1:0] alloc_tenant;
  logic [Checked-1:0] alloc_within_limit;
  logic [Checked-1:0] count_within_limit;
  logic [Checked-1:0] count_matches_slots;

  assign alloc_idx = alloc_slot_i[SlotIdxW-1:0];
  assign alloc_tenant = alloc_hdr_i.tenant[TenantIdxW-1:0];

  for (genvar k = 0; k < Checked; k++) begin : g_tenant
    logic [TenantIdxW-1:0] t;
    count_t limit;
    count_t count;
    count_t limit_before_q;
    count_t limit_before2_q;
    count_t tally;
    count_t held;
    count_t held_q;
    logic lowered;
    logic lowered_q;

    assign t = AllTenants ? TenantIdxW'(k) : watched_i;
    assign limit = tenant_cfg_i[t].job_limit;
    assign count = job_count_i[t];

    always_ff @(posedge clk_i) begin
      limit_before_q  <= limit;
      limit_before2_q <= limit_before_q;
    end

    always_comb begin
      tally = '0;
      for (int i = 0; i < NumJobSlots; i++) begin
        if ((slot_state_i[i] != SLOT_FREE) && (slot_hdr_i[i].tenant == tenant_t'(t))) begin
          tally = tally + 1'b1;
        end
      end
    end

    assign lowered = limit < limit_before_q;
    assign held = lowered ? count : held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lowered_q <= 1'b0;
        held_q <= '0;
      end else begin
        lowered_q <= lowered_q || lowered;
        held_q <= held;
      end
    end

    assign alloc_within_limit[k] = !alloc_valid_i || (alloc_tenant != t) ||
        (count < limit_before2_q);
    assign count_within_limit[k] = (count <= limit) ||
        ((lowered || lowered_q) && (32'(count) <= 32'(held) + 1));
    assign count_matches_slots[k] = count == tally;
  end

  // stalls of q_in inside a packet while every downstream handshake is ready
  logic check_pend_q;
  logic ready_all;
  logic stall;
  logic [$clog2(StallBound + 2)-1:0] stall_q;

  assign ready_all = qbuf_wr_ready_i && fill_ready_i && append_ready_i && err_ready_i &&
      check_ready_i && (check_rsp_valid_i || !check_pend_q);
  assign stall = !at_header_q && ready_all && !q_in_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pend_q <= 1'b0;
      stall_q <= '0;
    end else begin
      if (check_valid_i && check_ready_i) begin
        check_pend_q <= 1'b1;
      end else if (check_rsp_valid_i) begin
        check_pend_q <= 1'b0;
      end
      if (!stall) begin
        stall_q <= '0;
      end else if (32'(stall_q) <= StallBound) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  logic with_credit;
  logic parsed_next;
  logic alloc_after_header;
  logic granted_allocated;
  logic refused_unallocated;
  logic alloc_slot_free;
  logic stall_in_bound;

  always_comb begin
    with_credit = !header_take || !allowed_before || credit_i[q_tenant];
    parsed_next = !taken_q || parsed_taken;
    alloc_after_header = !alloc_valid_i || taken_q;
    granted_allocated = !(taken_q && granted_q) || (alloc_valid_i == allowed_now);
    refused_unallocated = !(taken_q && !granted_q) || !alloc_valid_i;
    alloc_slot_free = !alloc_valid_i || (free_valid_i && (slot_state_i[alloc_idx] == SLOT_FREE));
    stall_in_bound = !stall || (32'(stall_q) < StallBound);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      header_taken_with_credit : assert (with_credit);
      header_parsed_next_cycle : assert (parsed_next);
      alloc_only_after_header : assert (alloc_after_header);
      granted_header_allocated : assert (granted_allocated);
      refused_header_not_allocated : assert (refused_unallocated);
      alloc_with_free_slot : assert (alloc_slot_free);
      alloc_below_decided_limit : assert (&alloc_within_limit);
      job_count_within_limit : assert (&count_within_limit);
      job_count_matches_slots : assert (&count_matches_slots);
      body_stall_bounded : assert (stall_in_bound);
    end
  end
`else
  `FK_ASSERT(header_taken_with_credit, header_take && allowed_before |-> credit_i[q_tenant])
  `FK_ASSERT(header_parsed_next_cycle, header_take |=> parsed_taken)
  `FK_ASSERT(alloc_only_after_header, alloc_valid_i |-> $past(header_take))
  `FK_ASSERT(granted_header_allocated,
             header_take && allowed_before |=> alloc_valid_i == allowed_now)
  `FK_ASSERT(refused_header_not_allocated, header_take && !allowed_before |=> !alloc_valid_i)
  `FK_ASSERT(alloc_with_free_slot,
             alloc_valid_i |-> free_valid_i && (slot_state_i[alloc_idx] == SLOT_FREE))
  `FK_ASSERT(alloc_below_decided_limit, &alloc_within_limit)
  `FK_ASSERT(job_count_within_limit, &count_within_limit)
  `FK_ASSERT(job_count_matches_slots, &count_matches_slots)
  `FK_ASSERT(body_stall_bounded, stall [* StallBound] |=> !stall)
`endif

endmodule
