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

    input logic                  enable_i,

    input frame_t frame_i,
    input logic [NumTenants-1:0] teardown_mask_i,

    // commands to fk_pgm
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output cmd_req_t cmd_o,
    input  logic     cpl_valid_i,
    input  cmd_rsp_t cpl_i,
    input  logic                  seq_release_valid_i,
    input  seq_t                  seq_release_i,
    input  logic [NumTenants-1:0] cmd_hold_i,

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
  localparam int unsigned NumIds = 2 ** CmdIdW;
  localparam int unsigned OutstandingW = 3;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [SeqIdxW-1:0] seq_idx_t;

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

  typedef struct packed {
    idx_t ring_index;
    logic [63:0] user_tag;
  } id_tag_t;

  typedef struct packed {
    status_e status;
    logic [15:0] hits;
    page_t anchor;
  } cpl_item_t;

  typedef struct packed {
    cmd_id_t id;
    tenant_idx_t tenant;
  } b_meta_t;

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
      .fetch_issue_i  (fetch_issue),
      .fetch_tenant_i (fetch_tenant),
      .land_ok_i      (land_ok),
      .land_fault_i   (land_fault),
      .land_drop_i    (land_drop),
      .land_tenant_i  (land_tenant),
      .disp_done_i    (disp_done),
      .disp_tenant_i  (disp_tenant_q),
      .cpl_hold_i     (cpl_hold),
      .cpl_alloc_i    (cpl_alloc),
      .cpl_tenant_i   (cpl_tenant),
      .replay_i       (replay_push),
      .replay_tenant_i(replay_tenant),
      .b_done_i       (b_done),
      .b_error_i      (b_error),
      .b_tenant_i     (b_tenant),
      .sq_base_o      (sq_base_q),
      .cq_base_o      (cq_base_q),
      .cq_alloc_o     (cq_alloc_q),
      .phase_o        (phase_q),
      .fault_o        (fault_q),
      .can_fetch_o    (can_fetch),
      .fetch_index_o  (fetch_index),
      .land_slot_o    (land_slot),
      .start_slot_o   (start_slot),
      .pending_o      (pending_q),
      .hold_o         (hold_q),
      .held_o         (held_q)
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
  logic [NumIds-1:0] id_free_q;
  cmd_id_t free_id;
  logic [NumSeqs-1:0] seq_busy_q;
  logic disp_any;

  always_comb begin
    in_pipe = '0;
    if (eval_valid_q) begin
      in_pipe[eval_tenant_q] = 1'b1;
    end
    if (check_q) begin
      in_pipe[disp_tenant_q] = 1'b1;
    end
  end

  assign disp_ok = pending_q & ~blocked_q & ~in_pipe;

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

  always_comb begin
    free_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (id_free_q[i]) begin
        free_id = cmd_id_t'(i);
      end
    end
  end

  // the read data stays until the next read, so a read waits while the checked entry cannot move
  logic eval_move;

  assign check_free = !check_q || disp_done || disp_blocked;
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
  assign disp_done = check_q && !disp_blocked && (|id_free_q) &&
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
      check_q <= eval_move || (check_q && !disp_done && !disp_blocked);
      // a blocked tenant retries after any completion from fk_pgm, also one that came while the
      // check was registered counts too, or the retry could wait for a completion never sent
      cpl_recent_q <= cpl_valid_i;
      if (cpl_valid_i) begin
        blocked_q <= '0;
      end else if (disp_blocked && !cpl_recent_q) begin
        blocked_q[disp_tenant_q] <= 1'b1;
      end
    end
  end

  // commands to fk_pgm
  logic cmd_valid_q;
  cmd_req_t cmd_q;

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

  always_ff @(posedge clk_i) begin
    if (cmd_send) begin
      cmd_q.id <= free_id;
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
  tenant_idx_t id_tenant_q[NumIds];
  seq_idx_t id_seq_q[NumIds];
  seq_idx_t id_seq_dst_q[NumIds];
  logic id_fork_q[NumIds];
  logic id_release;
  cmd_id_t id_release_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q  <= '1;
      seq_busy_q <= '0;
    end else begin
      if (disp_done) begin
        id_free_q[free_id] <= 1'b0;
      end
      if (id_release) begin
        id_free_q[id_release_id] <= 1'b1;
      end
      if (cpl_valid_i) begin
        seq_busy_q[id_seq_q[cpl_i.id]] <= 1'b0;
        if (id_fork_q[cpl_i.id]) begin
          seq_busy_q[id_seq_dst_q[cpl_i.id]] <= 1'b0;
        end
      end
      if (cmd_send) begin
        seq_busy_q[seq_idx_t'(check_data_q.seq)] <= 1'b1;
        if (fork_q) begin
          seq_busy_q[seq_idx_t'(check_data_q.seq_dst)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_done) begin
      id_tenant_q[free_id] <= disp_tenant_q;
      id_seq_q[free_id] <= seq_idx_t'(check_data_q.seq);
      id_seq_dst_q[free_id] <= seq_idx_t'(check_data_q.seq_dst);
      id_fork_q[free_id] <= fork_q;
    end
  end

  id_tag_t cpl_tag;
  cmd_id_t tag_raddr;
  logic tag_read;

  fk_ram_1r1w #(
      .Width($bits(id_tag_t)),
      .Depth(NumIds)
  ) u_id_tags (
      .clk_i,
      .we_i   (disp_done),
      .waddr_i(free_id),
      .wdata_i({check_data_q.ring_index, check_data_q.user_tag}),
      .re_i   (tag_read),
      .raddr_i(tag_raddr),
      .rdata_o(cpl_tag)
  );

  // completions, from fk_pgm, from the checks here or held ones again, queued by id
  logic cpl_fifo_valid;
  logic cpl_fifo_ready;
  logic [CmdIdW:0] cpl_fifo_count_unused;
  logic cpl_pop;
  logic local_push;
  logic item_write;
  cmd_id_t cpl_push_id;
  cmd_id_t cpl_head_id;
  cpl_item_t cpl_push_item;
  cpl_item_t cpl_item;

  assign local_push = disp_done && local_q;
  assign item_write = cpl_valid_i || local_push;

  always_comb begin
    if (cpl_valid_i) begin
      cpl_push_id   = cpl_i.id;
      cpl_push_item = '{status: cpl_i.status, hits: cpl_i.hits, anchor: cpl_i.anchor};
    end else begin
      cpl_push_id   = free_id;
      cpl_push_item = '{status: local_status_q, hits: '0, anchor: '1};
    end
  end

  fk_ram_1r1w #(
      .Width($bits(cpl_item_t)),
      .Depth(NumIds)
  ) u_id_items (
      .clk_i,
      .we_i   (item_write),
      .waddr_i(cpl_push_id),
      .wdata_i(cpl_push_item),
      .re_i   (tag_read),
      .raddr_i(tag_raddr),
      .rdata_o(cpl_item)
  );

  // held completions go back into the queue once their ring has been set up again
  logic [NumIds-1:0] held_id_q;
  logic [NumIds-1:0] replay_ok;
  cmd_id_t replay_id;

  for (genvar i = 0; i < NumIds; i++) begin : g_replay_ok
    assign replay_ok[i] = held_id_q[i] && !hold_q[id_tenant_q[i]];
  end

  always_comb begin
    replay_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (replay_ok[i]) begin
        replay_id = cmd_id_t'(i);
      end
    end
  end

  assign replay_push   = (|replay_ok) && !item_write;
  assign replay_tenant = id_tenant_q[replay_id];

  fk_fifo #(
      .Width(CmdIdW),
      .Depth(NumIds),
      .AcceptOnPop(1'b0)
  ) u_cpl_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (item_write || replay_push),
      .in_ready_o (cpl_fifo_ready),
      .in_data_i  (item_write ? cpl_push_id : replay_id),
      .out_valid_o(cpl_fifo_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head_id),
      .count_o    (cpl_fifo_count_unused)
  );

  // completion writes: read the id's tag and result, then issue AW and W together
  logic wr_stage_q;
  cmd_id_t wr_id_q;
  logic aw_valid_q;
  logic w_valid_q;
  host_addr_t aw_addr_q;
  cpl_entry_t w_entry_q;
  logic b_meta_ready;
  logic b_meta_valid;
  logic [OutstandingW:0] b_meta_count_unused;
  b_meta_t b_meta;
  tenant_idx_t wr_tenant;
  logic wr_go;
  logic b_held;
  b_meta_t b_meta_in;

  assign cpl_pop = cpl_fifo_valid && !wr_stage_q;
  assign tag_read = cpl_pop;
  assign tag_raddr = cpl_head_id;
  assign wr_tenant = id_tenant_q[wr_id_q];
  assign wr_go = wr_stage_q && (hold_q[wr_tenant] || (!aw_valid_q && !w_valid_q && b_meta_ready));
  assign cpl_hold = wr_go && hold_q[wr_tenant];
  assign cpl_alloc = wr_go && !hold_q[wr_tenant];
  assign cpl_tenant = wr_tenant;
  assign b_held = b_done && (b_error || hold_q[b_meta.tenant]);
  assign id_release = b_done && !b_held;
  assign id_release_id = b_meta.id;
  assign b_meta_in = '{id: wr_id_q, tenant: wr_tenant};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_id_q <= '0;
    end else begin
      if (cpl_hold) begin
        held_id_q[wr_id_q] <= 1'b1;
      end
      if (b_held) begin
        held_id_q[b_meta.id] <= 1'b1;
      end
      if (replay_push) begin
        held_id_q[replay_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_stage_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (cpl_pop) begin
        wr_stage_q <= 1'b1;
      end else if (wr_go) begin
        wr_stage_q <= 1'b0;
      end
      if (cpl_alloc) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
      end else begin
        if (host_awready_i) aw_valid_q <= 1'b0;
        if (host_wready_i) w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_pop) begin
      wr_id_q <= cpl_head_id;
    end
    if (cpl_alloc) begin
      aw_addr_q <= {cq_base_q[wr_tenant], 6'b0} + host_addr_t'({cq_alloc_q[wr_tenant], 4'b0});
      w_entry_q <= '{
          user_tag: cpl_tag.user_tag,
          anchor: cpl_item.anchor,
          hits: cpl_item.hits,
          reserved: '0,
          phase: phase_q[wr_tenant],
          status: cpl_item.status,
          ring_index: 16'(cpl_tag.ring_index)
      };
    end
  end

  assign host_awvalid_o = aw_valid_q;
  assign host_awid_o = '0;
  assign host_awaddr_o = aw_addr_q;
  assign host_awlen_o = '0;
  assign host_awsize_o = 3'($clog2(HostDataW / 8));
  assign host_awburst_o = 2'b01;
  assign host_wvalid_o = w_valid_q;
  assign host_wdata_o = w_entry_q;
  assign host_wstrb_o = '1;
  assign host_wlast_o = 1'b1;

  fk_fifo #(
      .Width($bits(b_meta_t)),
      .Depth(2 ** OutstandingW),
      .AcceptOnPop(1'b0)
  ) u_b_meta (
      .clk_i,
      .rst_ni,
      .in_valid_i (cpl_alloc),
      .in_ready_o (b_meta_ready),
      .in_data_i  (b_meta_in),
      .out_valid_o(b_meta_valid),
      .out_ready_i(b_done),
      .out_data_o (b_meta),
      .count_o    (b_meta_count_unused)
  );

  assign host_bready_o = b_meta_valid;
  assign b_done = host_bvalid_i && host_bready_o;
  assign b_error = |host_bresp_i;
  assign b_tenant = b_meta.tenant;

  // errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.mem_read_error <= tok_error || land_fault;
      err_o.mem_write_error <= b_done && b_error;
      err_o.ring_fault <= land_fault || (b_done && b_error);
      err_o.packet_error <= 1'b0;
    end
  end

  `FK_ASSERT_KNOWN(cpl_valid_known, cpl_valid_i)
  `FK_ASSERT(one_stage_a_tenant, eval_valid_q && check_q |-> eval_tenant_q != disp_tenant_q)
  `FK_ASSERT(sent_sequence_free, cmd_send |-> !seq_busy_q[seq_idx_t'(check_data_q.seq)] &&
             !(fork_q && seq_busy_q[seq_idx_t'(check_data_q.seq_dst)]))
  `FK_ASSERT(cpl_id_in_use, cpl_valid_i |-> !id_free_q[cpl_i.id])
  `FK_ASSERT(cpl_fifo_room, (item_write || replay_push) |-> cpl_fifo_ready)
  `FK_ASSERT(held_id_in_use, held_id_q == (held_id_q & ~id_free_q))
  `FK_ASSERT(b_expected, host_bvalid_i |-> b_meta_valid)

  // the period frame places descriptor reads in host cycles that no lookup slot owns
  logic frame_unused;
  assign frame_unused = ^frame_i;

  // completions release their sequences, and no tenant is held
  logic seq_release_unused;
  assign seq_release_unused = seq_release_valid_i ^ (^seq_release_i) ^ (^cmd_hold_i) ^
      cpl_i.seq_hold;

endmodule
