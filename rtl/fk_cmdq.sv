`include "fk_assert.svh"

module fk_cmdq
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // host AXI4 manager
    output logic                 host_awvalid_o,
    input  logic                 host_awready_i,
    output logic [  HostIdW-1:0] host_awid_o,
    output logic [HostAddrW-1:0] host_awaddr_o,
    output logic [          7:0] host_awlen_o,
    output logic [          2:0] host_awsize_o,
    output logic [          1:0] host_awburst_o,
    output logic                 host_wvalid_o,
    input  logic                 host_wready_i,
    output logic [HostDataW-1:0] host_wdata_o,
    output logic [HostStrbW-1:0] host_wstrb_o,
    output logic                 host_wlast_o,
    input  logic                 host_bvalid_i,
    output logic                 host_bready_o,
    // one write ID is used, so responses return in issue order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  HostIdW-1:0] host_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          1:0] host_bresp_i,
    output logic                 host_arvalid_o,
    input  logic                 host_arready_i,
    output logic [  HostIdW-1:0] host_arid_o,
    output logic [HostAddrW-1:0] host_araddr_o,
    output logic [          7:0] host_arlen_o,
    output logic [          2:0] host_arsize_o,
    output logic [          1:0] host_arburst_o,
    input  logic                 host_rvalid_i,
    output logic                 host_rready_o,
    input  logic [  HostIdW-1:0] host_rid_i,
    input  logic [HostDataW-1:0] host_rdata_i,
    input  logic [          1:0] host_rresp_i,
    input  logic                 host_rlast_i,

    // ring registers and interrupts
    input  logic                           ring_reg_valid_i,
    input  ring_reg_req_t                  ring_reg_i,
    output logic                           ring_reg_rsp_valid_o,
    output ring_reg_rsp_t                  ring_reg_rsp_o,
    output logic          [NumTenants-1:0] irq_o,

    input logic enable_i,

    input frame_t frame_i,
    input logic [NumTenants-1:0] teardown_mask_i,

    // commands to fk_pgm
    output logic                      cmd_valid_o,
    input  logic                      cmd_ready_i,
    output cmd_req_t                  cmd_o,
    input  logic                      cpl_valid_i,
    input  cmd_rsp_t                  cpl_i,
    input  logic                      seq_release_valid_i,
    input  seq_t                      seq_release_i,
    input  logic     [NumTenants-1:0] cmd_hold_i,

    // token blocks for fk_rtree
    input  logic           tok_fetch_valid_i,
    output logic           tok_fetch_ready_o,
    input  tok_fetch_req_t tok_fetch_i,
    output logic           tok_data_valid_o,
    input  logic           tok_data_ready_i,
    output tok_fetch_rsp_t tok_data_o,

    output err_events_t err_o
);

  localparam int unsigned NumSeqs = num_seqs(Build);
  localparam int unsigned IdxW = 12;
  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned SeqIdxW = $clog2(NumSeqs);
  localparam int unsigned BaseW = HostAddrW - 6;
  localparam int unsigned TenantIds = 2 ** TenantCmdIdW;
  localparam int unsigned NumIds = NumTenants * TenantIds;
  localparam int unsigned IdIdxW = $clog2(NumIds);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [SeqIdxW-1:0] seq_idx_t;
  typedef logic [TenantCmdIdW-1:0] own_id_t;
  typedef logic [IdIdxW-1:0] id_idx_t;

  // sequences of a started command, kept until its completion
  typedef struct packed {
    logic fork_op;
    seq_idx_t seq_dst;
    seq_idx_t seq;
  } id_seqs_t;

  // descriptor fields kept while a command waits to start
  typedef struct packed {
    idx_t ring_index;
    logic [63:0] user_tag;
    logic [63:0] address;
    logic [31:0] count;
    logic [15:0] seq_dst;
    logic [15:0] seq;
    logic [7:0] flags;
    logic [7:0] opcode;
  } pending_t;

  // ring registers and counters
  logic [NumTenants-1:0][BaseW-1:0] sq_base_q;
  logic [NumTenants-1:0][BaseW-1:0] cq_base_q;
  idx_t [NumTenants-1:0] cq_alloc_q;
  logic [NumTenants-1:0] phase_q;
  logic [NumTenants-1:0] fault_q;
  logic [NumTenants-1:0] can_fetch;
  idx_t [NumTenants-1:0] fetch_index;
  logic [NumTenants-1:0][QueueW-1:0] land_slot;
  logic [NumTenants-1:0][QueueW-1:0] start_slot;
  logic [NumTenants-1:0] pending_q;
  logic [NumTenants-1:0] blocked_q;
  logic [NumTenants-1:0] hold_q;
  logic [NumTenants-1:0] held_q;

  logic fetch_issue;
  tenant_idx_t fetch_tenant;
  logic land_ok;
  logic land_fault;
  logic land_drop;
  tenant_idx_t land_tenant;
  logic cpl_hold;
  logic replay_push;
  tenant_idx_t replay_tenant;
  logic disp_done;
  tenant_idx_t disp_tenant_q;
  logic cpl_alloc;
  tenant_idx_t cpl_tenant;
  logic b_done;
  logic b_error;
  tenant_idx_t b_tenant;

  // ring window access
  // Registered before it is decoded, which adds a wait state to the access. The response still
  // follows the write, so a later access or doorbell sees the new value.
  logic ring_reg_valid_q;
  ring_reg_req_t ring_reg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_reg_valid_q <= 1'b0;
      ring_reg_q <= '0;
    end else begin
      ring_reg_valid_q <= ring_reg_valid_i;
      if (ring_reg_valid_i) begin
        ring_reg_q <= ring_reg_i;
      end
    end
  end

  fk_cmdq_ring #(
      .Build(Build),
      .IdxW (IdxW)
  ) u_ring (
      .clk_i,
      .rst_ni,
      .ring_reg_valid_i(ring_reg_valid_q),
      .ring_reg_i      (ring_reg_q),
      .ring_reg_rsp_valid_o,
      .ring_reg_rsp_o,
      .irq_o,
      .teardown_mask_i,
      .fetch_issue_i   (fetch_issue),
      .fetch_tenant_i  (fetch_tenant),
      .land_ok_i       (land_ok),
      .land_fault_i    (land_fault),
      .land_drop_i     (land_drop),
      .land_tenant_i   (land_tenant),
      .disp_done_i     (disp_done),
      .disp_tenant_i   (disp_tenant_q),
      .cpl_hold_i      (cpl_hold),
      .cpl_alloc_i     (cpl_alloc),
      .cpl_tenant_i    (cpl_tenant),
      .replay_i        (replay_push),
      .replay_tenant_i (replay_tenant),
      .b_done_i        (b_done),
      .b_error_i       (b_error),
      .b_tenant_i      (b_tenant),
      .sq_base_o       (sq_base_q),
      .cq_base_o       (cq_base_q),
      .cq_alloc_o      (cq_alloc_q),
      .phase_o         (phase_q),
      .fault_o         (fault_q),
      .can_fetch_o     (can_fetch),
      .fetch_index_o   (fetch_index),
      .land_slot_o     (land_slot),
      .start_slot_o    (start_slot),
      .pending_o       (pending_q),
      .hold_o          (hold_q),
      .held_o          (held_q)
  );

  // descriptor reads, up to four a tenant ahead of their start, round robin over tenants
  logic [NumTenants-1:0] fetch_ok;
  logic fetch_any;
  tenant_idx_t fetch_last_q;

  assign fetch_ok = can_fetch & ~held_q & {NumTenants{enable_i}};

  fk_rr_pick #(
      .Width(NumTenants)
  ) u_fetch_pick (
      .clk_i,
      .rst_ni,
      .request_i(fetch_ok),
      .last_i   (fetch_last_q),
      .valid_o  (fetch_any),
      .pick_o   (fetch_tenant)
  );

  // host reads: descriptors and token blocks
  logic desc_ready;
  logic land_valid;
  logic land_error;
  logic tok_error;
  idx_t land_index;
  // reserved descriptor fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_desc_t land_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_issue = fetch_any && desc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_last_q <= '0;
    end else if (fetch_issue) begin
      fetch_last_q <= fetch_tenant;
    end
  end

  fk_cmdq_rd #(
      .Build(Build)
  ) u_rd (
      .clk_i,
      .rst_ni,
      .host_arvalid_o,
      .host_arready_i,
      .host_arid_o,
      .host_araddr_o,
      .host_arlen_o,
      .host_arsize_o,
      .host_arburst_o,
      .host_rvalid_i,
      .host_rready_o,
      .host_rid_i,
      .host_rdata_i,
      .host_rresp_i,
      .host_rlast_i,
      .enable_i,
      .frame_i,
      .desc_ready_o (desc_ready),
      .desc_issue_i (fetch_issue),
      .desc_tenant_i(fetch_tenant),
      .desc_index_i (fetch_index[fetch_tenant]),
      .desc_base_i  ({sq_base_q[fetch_tenant], 6'b0}),
      .tok_fetch_valid_i,
      .tok_fetch_ready_o,
      .tok_fetch_i,
      .tok_data_valid_o,
      .tok_data_ready_i,
      .tok_data_o,
      .land_valid_o (land_valid),
      .land_error_o (land_error),
      .land_tenant_o(land_tenant),
      .land_index_o (land_index),
      .land_desc_o  (land_desc),
      .tok_error_o  (tok_error)
  );

  // reads that land after a fault of their ring are dropped, as never fetched
  assign land_ok = land_valid && !land_error && !fault_q[land_tenant];
  assign land_fault = land_valid && land_error && !fault_q[land_tenant];
  assign land_drop = land_valid && fault_q[land_tenant];

  // landed descriptors wait here for their start
  pending_t land_pending;
  pending_t disp_pending;
  logic disp_read;
  tenant_idx_t disp_pick;

  always_comb begin
    land_pending = '{
        ring_index: land_index,
        user_tag: land_desc.user_tag,
        address: land_desc.address,
        count: land_desc.count,
        seq_dst: land_desc.seq_dst,
        seq: land_desc.seq,
        flags: land_desc.flags,
        opcode: land_desc.opcode
    };
  end

  fk_ram_1r1w #(
      .Width($bits(pending_t)),
      .Depth(NumTenants * QueueDepth)
  ) u_pending (
      .clk_i,
      .we_i   (land_ok),
      .waddr_i({land_tenant, land_slot[land_tenant]}),
      .wdata_i(land_pending),
      .re_i   (disp_read),
      .raddr_i({disp_pick, start_slot[disp_pick]}),
      .rdata_o(disp_pending)
  );

  // start: read, check, then hand on; a tenant is in at most one stage, so its next entry is
  // read only once its start slot has moved
  logic [NumTenants-1:0] disp_ok;
  logic [NumTenants-1:0] in_pipe;
  tenant_idx_t disp_last_q;
  logic eval_valid_q;
  tenant_idx_t eval_tenant_q;
  logic check_q;
  pending_t check_data_q;
  logic check_free;
  logic disp_blocked;
  logic [NumTenants-1:0][TenantIds-1:0] id_busy_q;
  own_id_t eval_id;
  own_id_t start_id_q;
  cmd_id_t start_id;
  logic [NumSeqs-1:0] seq_busy_q;
  logic disp_any;
  logic disp_parked;
  logic disp_wait;

  always_comb begin
    in_pipe = '0;
    if (eval_valid_q) begin
      in_pipe[eval_tenant_q] = 1'b1;
    end
    if (check_q) begin
      in_pipe[disp_tenant_q] = 1'b1;
    end
  end

  assign disp_ok = pending_q & ~blocked_q & ~in_pipe & ~cmd_hold_i;

  fk_rr_pick #(
      .Width(NumTenants)
  ) u_disp_pick (
      .clk_i,
      .rst_ni,
      .request_i(disp_ok),
      .last_i   (disp_last_q),
      .valid_o  (disp_any),
      .pick_o   (disp_pick)
  );

  // The id is chosen a stage ahead of the start. Only the tenant's own start takes its ids,
  // and the tenant sits in one stage at a time, so the id is still free at the start.
  always_comb begin
    eval_id = '0;
    for (int i = TenantIds - 1; i >= 0; i--) begin
      if (!id_busy_q[eval_tenant_q][i]) begin
        eval_id = own_id_t'(i);
      end
    end
  end

  assign start_id = {tenant_t'(disp_tenant_q), start_id_q};

  // the read data stays until the next read, so a read waits while the checked entry cannot move
  logic eval_move;

  assign check_free = !check_q || disp_done || disp_blocked || disp_parked;
  assign eval_move  = eval_valid_q && check_free;
  assign disp_read  = disp_any && (!eval_valid_q || check_free);

  // checks made here, ahead of fk_pgm's, registered before the decision
  logic fork_op;
  logic known_op;
  logic seq_in_range;
  logic seq_wait;
  logic sent_seq_match;
  logic fork_q;
  logic local_q;
  logic wait_q;
  status_e local_status_q;
  logic cmd_free;
  logic cpl_push_free;
  logic cpl_recent_q;
  logic cmd_send;
  logic cmd_valid_q;
  cmd_req_t cmd_q;
  logic cmd_taken_q;
  tenant_idx_t cmd_taken_tenant_q;
  logic unblock;
  logic seq_freed;

  assign known_op = (disp_pending.opcode >= OP_OPEN) && (disp_pending.opcode <= OP_UNPIN);
  assign fork_op = disp_pending.opcode == OP_FORK;
  assign seq_in_range = (disp_pending.seq < 16'(NumSeqs)) &&
      (!fork_op || (disp_pending.seq_dst < 16'(NumSeqs)));

  // the command handed on in this cycle marks its sequences busy only from the next one
  assign sent_seq_match = cmd_send && (
      (disp_pending.seq == check_data_q.seq) ||
      (fork_q && (disp_pending.seq == check_data_q.seq_dst)) ||
      (fork_op && (disp_pending.seq_dst == check_data_q.seq)) ||
      (fork_op && fork_q && (disp_pending.seq_dst == check_data_q.seq_dst)));
  assign seq_wait = seq_busy_q[seq_idx_t'(disp_pending.seq)] ||
      (fork_op && seq_busy_q[seq_idx_t'(disp_pending.seq_dst)]) || sent_seq_match;

  always_ff @(posedge clk_i) begin
    if (eval_move) begin
      start_id_q <= eval_id;
      check_data_q <= disp_pending;
      fork_q <= fork_op;
      local_q <= !known_op || teardown_mask_i[eval_tenant_q] || !seq_in_range;
      wait_q <= seq_wait;
      local_status_q <= !known_op ? ST_BAD_OPCODE :
          (teardown_mask_i[eval_tenant_q] ? ST_TORN_DOWN : ST_BAD_SEQ);
    end
  end

  assign cmd_free = !cmd_valid_o || cmd_ready_i;
  assign cpl_push_free = !cpl_valid_i;
  assign disp_blocked = check_q && !local_q && wait_q;
  // a held tenant leaves the stage and is picked again once its hold is gone
  assign disp_parked = check_q && !disp_blocked && cmd_hold_i[disp_tenant_q];
  // fk_pgm has two cycles after it takes a command to hold the tenant's next one
  assign disp_wait = (cmd_valid_q && (cmd_q.tenant == tenant_t'(disp_tenant_q))) ||
      (cmd_taken_q && (cmd_taken_tenant_q == disp_tenant_q));
  assign disp_done = check_q && !disp_blocked && !disp_parked && !disp_wait &&
      (local_q ? cpl_push_free : cmd_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_last_q <= '0;
      eval_valid_q <= 1'b0;
      eval_tenant_q <= '0;
      disp_tenant_q <= '0;
      blocked_q <= '0;
      check_q <= 1'b0;
      cpl_recent_q <= 1'b0;
    end else begin
      if (disp_read) begin
        disp_last_q   <= disp_pick;
        eval_tenant_q <= disp_pick;
      end
      eval_valid_q <= disp_read || (eval_valid_q && !eval_move);
      if (eval_move) begin
        disp_tenant_q <= eval_tenant_q;
      end
      check_q <= eval_move || (check_q && !disp_done && !disp_blocked && !disp_parked);
      // A blocked tenant retries after any completion or sequence release from fk_pgm. A busy
      // bit that was cleared while the check was registered counts too, or the retry could wait
      // for an event that is never sent.
      cpl_recent_q <= seq_freed;
      if (unblock) begin
        blocked_q <= '0;
      end else if (disp_blocked && !cpl_recent_q) begin
        blocked_q[disp_tenant_q] <= 1'b1;
      end
    end
  end

  // commands to fk_pgm
  assign cmd_send = disp_done && !local_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_send) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_taken_q <= 1'b0;
      cmd_taken_tenant_q <= '0;
    end else begin
      cmd_taken_q <= cmd_valid_q && cmd_ready_i;
      cmd_taken_tenant_q <= tenant_idx_t'(cmd_q.tenant);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_send) begin
      cmd_q.id <= start_id;
      cmd_q.opcode <= opcode_e'(check_data_q.opcode);
      cmd_q.speculative <= check_data_q.flags[CmdFlagSpeculative];
      cmd_q.tenant <= tenant_t'(disp_tenant_q);
      cmd_q.seq <= SeqW'(check_data_q.seq);
      cmd_q.seq_dst <= SeqW'(check_data_q.seq_dst);
      cmd_q.count <= check_data_q.count;
      cmd_q.address <= check_data_q.address;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // command ids and busy sequences
  // A completion names only its id, so its sequences are read from a RAM and their busy bits
  // clear a cycle after it.
  logic id_release;
  cmd_id_t id_release_id;
  logic [NumTenants-1:0][TenantIds-1:0] held_id;
  logic cpl_seqs_valid_q;
  logic cpl_seq_hold_q;
  id_seqs_t start_seqs;
  id_seqs_t cpl_seqs;

  assign start_seqs = '{
          fork_op: fork_q,
          seq_dst: seq_idx_t'(check_data_q.seq_dst),
          seq: seq_idx_t'(check_data_q.seq)
      };

  fk_ram_1r1w #(
      .Width($bits(id_seqs_t)),
      .Depth(NumIds)
  ) u_id_seqs (
      .clk_i,
      .we_i   (disp_done),
      .waddr_i(id_idx_t'(start_id)),
      .wdata_i(start_seqs),
      .re_i   (cpl_valid_i),
      .raddr_i(id_idx_t'(cpl_i.id)),
      .rdata_o(cpl_seqs)
  );

  assign seq_freed = cpl_seqs_valid_q || seq_release_valid_i;
  assign unblock   = cpl_valid_i || seq_freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      seq_busy_q <= '0;
      cpl_seqs_valid_q <= 1'b0;
      cpl_seq_hold_q <= 1'b0;
    end else begin
      if (disp_done) begin
        id_busy_q[disp_tenant_q][start_id_q] <= 1'b1;
      end
      if (id_release) begin
        id_busy_q[tenant_idx_t'(id_release_id>>TenantCmdIdW)][own_id_t'(id_release_id)] <= 1'b0;
      end
      cpl_seqs_valid_q <= cpl_valid_i;
      cpl_seq_hold_q   <= cpl_i.seq_hold;
      // a completion with seq_hold leaves its sequence busy until fk_pgm releases it
      if (cpl_seqs_valid_q && !cpl_seq_hold_q) begin
        seq_busy_q[cpl_seqs.seq] <= 1'b0;
      end
      if (cpl_seqs_valid_q && cpl_seqs.fork_op) begin
        seq_busy_q[cpl_seqs.seq_dst] <= 1'b0;
      end
      if (seq_release_valid_i) begin
        seq_busy_q[seq_idx_t'(seq_release_i)] <= 1'b0;
      end
      if (cmd_send) begin
        seq_busy_q[seq_idx_t'(check_data_q.seq)] <= 1'b1;
        if (fork_q) begin
          seq_busy_q[seq_idx_t'(check_data_q.seq_dst)] <= 1'b1;
        end
      end
    end
  end

  // completion writes
  fk_cmdq_cpl #(
      .Build(Build),
      .IdxW (IdxW)
  ) u_cpl (
      .clk_i,
      .rst_ni,
      .start_i         (disp_done),
      .start_id_i      (start_id),
      .start_index_i   (check_data_q.ring_index),
      .start_user_tag_i(check_data_q.user_tag),
      .local_i         (disp_done && local_q),
      .local_status_i  (local_status_q),
      .cpl_valid_i,
      .cpl_i,
      .hold_i          (hold_q),
      .cq_base_i       (cq_base_q),
      .cq_alloc_i      (cq_alloc_q),
      .phase_i         (phase_q),
      .host_awvalid_o,
      .host_awready_i,
      .host_awid_o,
      .host_awaddr_o,
      .host_awlen_o,
      .host_awsize_o,
      .host_awburst_o,
      .host_wvalid_o,
      .host_wready_i,
      .host_wdata_o,
      .host_wstrb_o,
      .host_wlast_o,
      .host_bvalid_i,
      .host_bready_o,
      .host_bresp_i,
      .cpl_hold_o      (cpl_hold),
      .cpl_alloc_o     (cpl_alloc),
      .cpl_tenant_o    (cpl_tenant),
      .replay_o        (replay_push),
      .replay_tenant_o (replay_tenant),
      .b_done_o        (b_done),
      .b_error_o       (b_error),
      .b_tenant_o      (b_tenant),
      .id_release_o    (id_release),
      .id_release_id_o (id_release_id),
      .held_id_o       (held_id)
  );

  // errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.mem_read_error <= ReadErrorsW'(tok_error) + ReadErrorsW'(land_fault);
      err_o.mem_write_error <= b_done && b_error;
      err_o.ring_fault <= RingFaultsW'(land_fault) + RingFaultsW'(b_done && b_error);
      err_o.packet_error <= 1'b0;
    end
  end

  `FK_ASSERT_KNOWN(cpl_valid_known, cpl_valid_i)
  `FK_ASSERT(one_stage_a_tenant, eval_valid_q && check_q |-> eval_tenant_q != disp_tenant_q)
  `FK_ASSERT(
      sent_sequence_free,
      cmd_send |-> !seq_busy_q[seq_idx_t'(check_data_q.seq)] && !(fork_q && seq_busy_q[seq_idx_t'(check_data_q.seq_dst)]))
  `FK_ASSERT(eval_id_free, eval_valid_q |-> !(&id_busy_q[eval_tenant_q]))
  `FK_ASSERT(cpl_id_in_use,
             cpl_valid_i |-> id_busy_q[tenant_idx_t'(cpl_i.id>>TenantCmdIdW)][own_id_t'(cpl_i.id)])
  `FK_ASSERT(held_id_in_use, held_id == (held_id & id_busy_q))
  `FK_ASSERT(
      release_in_use,
      id_release |-> id_busy_q[tenant_idx_t'(id_release_id>>TenantCmdIdW)][own_id_t'(id_release_id)])

  // sequences of fk_pgm are in the build's range, which the small build's index is sized for
  logic seq_release_range_unused;
  assign seq_release_range_unused = ^({1'b0, seq_release_i} >> SeqIdxW);

  `FK_ASSERT(release_in_range, seq_release_valid_i |-> 32'(seq_release_i) < NumSeqs)
  `FK_ASSERT(no_send_when_held, cmd_send |-> !cmd_hold_i[disp_tenant_q])
  `FK_ASSERT(release_of_busy, seq_release_valid_i |-> seq_busy_q[seq_idx_t'(seq_release_i)])
  `FK_ASSERT(taken_tenant_start_order,
             cmd_send && cmd_taken_q |-> cmd_taken_tenant_q != disp_tenant_q)

endmodule
