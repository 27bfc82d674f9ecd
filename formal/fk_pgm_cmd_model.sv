`include "fk_assert.svh"

// Stands in for fk_pgm_cmd in the page reuse job. Every cycle it may send one record operation
// that the command engine can send: an allocation of the spare page, a reference or pin taken on
// a page in use, or a release of a reference it holds, on the command port or in the release
// share. It keeps a count of the references each tenant holds on each page and of the pins, and
// sends only what those counts allow.
module fk_pgm_cmd
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTenants = num_tenants(Build),
    parameter int unsigned NumSeqs = num_seqs(Build),
    parameter int unsigned PostDepth = 4096,
    parameter int unsigned ModelPages = 8,
    parameter int unsigned ModelTenants = 2,
    localparam int unsigned WriteCountW = 8,
    localparam int unsigned PostCountW = $clog2(PostDepth + 1),
    localparam int unsigned PostTicketW = $clog2(PostDepth + 64) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input logic        [NumTenants-1:0] teardown_mask_i,

    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  cmd_req_t                  cmd_i,
    output logic                      cpl_valid_o,
    output cmd_rsp_t                  cpl_o,
    output logic     [NumTenants-1:0] cmd_hold_o,
    output logic                      seq_release_valid_o,
    output seq_t                      seq_release_o,

    input  logic    teardown_valid_i,
    output logic    teardown_ready_o,
    input  tenant_t teardown_tenant_i,
    output logic    teardown_done_o,

    output logic         lookup_valid_o,
    input  logic         lookup_ready_i,
    output lookup_req_t  lookup_o,
    input  logic         lookup_done_valid_i,
    input  lookup_rsp_t  lookup_done_i,
    output logic         lookup_done_pop_o,
    input  logic         lookup_charged_i,
    input  lookup_t      lookup_charged_id_i,
    input  logic         lookup_stop_valid_i,
    input  lookup_stop_t lookup_stop_i,

    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i,

    output logic rel_uop_valid_o,
    input  logic rel_uop_ready_i,
    output uop_t rel_uop_o,
    input  logic rel_uop_rsp_valid_i,

    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    input logic                   post_push_i,
    input seq_t                   post_seq_i,
    input logic                   post_pop_i,
    input logic [ PostCountW-1:0] post_count_i,
    input logic [WriteCountW-1:0] map_write_issued_i,
    input logic [WriteCountW-1:0] map_write_acked_i,
    input logic [WriteCountW-1:0] map_post_acked_i,

    output logic fence_valid_o,
    output seq_t fence_seq_o,
    input  logic fence_busy_i,
    output logic page_hold_valid_o,
    output seq_t page_hold_seq_o,

    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,

    input  logic  spare_valid_i,
    input  page_t spare_page_i,
    input  logic  spare_fresh_i,
    output logic  spare_take_o,
    output logic  evict_req_o,

    output tenant_t                      acct_tenant_o,
    input  page_count_t                  acct_used_i,
    input  page_count_t                  acct_pinned_i,
    input  logic                         acct_settled_i,
    input  logic        [PageCountW+6:0] excess_sum_i,
    input  logic        [PageCountW+6:0] pool_i,
    input  page_count_t                  pages_available_i,
    output logic                         acct_valid_o,
    output tenant_t                      acct_delta_tenant_o,
    output page_count_t                  acct_delta_o,

    output logic    [NumSeqs-1:0] seq_valid_o,
    output tenant_t [NumSeqs-1:0] seq_owner_o,
    output len_t    [NumSeqs-1:0] seq_spec_len_o,
    output logic                  anchor_we_o,
    output seq_t                  anchor_seq_o,
    output page_t                 anchor_o,
    output logic    [   BlockW:0] anchor_depth_o,
    output hold_t                 hold_o
);

  localparam int unsigned PageIdxW = $clog2(ModelPages);
  localparam int unsigned TenantIdxW = (ModelTenants > 1) ? $clog2(ModelTenants) : 1;
  localparam int unsigned CountMax = 3;

  typedef logic [1:0] count_t;
  typedef logic [PageIdxW-1:0] page_idx_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  localparam logic [2:0] ChoiceAlloc = 3'd0;
  localparam logic [2:0] ChoiceShare = 3'd1;
  localparam logic [2:0] ChoiceRelease = 3'd2;
  localparam logic [2:0] ChoicePin = 3'd3;
  localparam logic [2:0] ChoiceUnpin = 3'd4;

  // The free choices are read through one register. Read directly from the free wire, the
  // choice that decided an operation and the choice that built it disagreed in the proof.
  localparam int unsigned PickW = 1 + 3 + TenantIdxW + PageIdxW + 2;

  (* anyseq *) logic [PickW-1:0] pick_free;
  logic [PickW-1:0] pick_q;
  logic choose;
  logic [2:0] choice;
  tenant_idx_t pick_tenant;
  page_idx_t pick_page;
  logic choice_unpin;
  logic choice_share_port;

  always_ff @(posedge clk_i) begin
    pick_q <= pick_free;
  end

  assign {choose, choice, pick_tenant, pick_page, choice_unpin, choice_share_port} = pick_q;

  // references held per tenant and page, and pins per page
  count_t [ModelTenants-1:0][ModelPages-1:0] refs_q;
  count_t [ModelPages-1:0] pins_q;
  logic [3:0] refs_total;

  // command port slot, release slot, and operations in the pipeline
  logic cmd_valid_q;
  uop_t cmd_uop_q;
  logic rel_valid_q;
  uop_t rel_uop_q;
  logic [2:0] in_pipe_q;
  logic share_wait_q;
  tenant_idx_t share_tenant_q;
  page_idx_t share_page_q;
  logic cmd_issue;
  logic cmd_free;
  logic rel_free;
  logic send_cmd;
  logic send_rel;
  logic legal;
  logic port_quiet;
  logic unpin_with_release;
  page_idx_t alloc_page;
  uop_t next_uop;

  always_comb begin
    refs_total = '0;
    for (int t = 0; t < ModelTenants; t++) begin
      refs_total = refs_total + 4'(refs_q[t][pick_page]);
    end
  end

  assign cmd_issue  = cmd_valid_q && uop_ready_i;
  assign cmd_free   = !cmd_valid_q || uop_ready_i;
  assign rel_free   = !rel_valid_q || rel_uop_ready_i;
  assign port_quiet = !cmd_valid_q && in_pipe_q == '0 && !share_wait_q;

  // A reference taken on a page in use waits for its answer, because its charge may find no
  // place. A release in the release share is sent only when no command operation is ahead of
  // it, since it can pass the command port.
  logic release_ok;
  logic alloc_ok;
  logic share_ok;
  logic pin_ok;
  logic unpin_ok;

  assign release_ok = refs_q[pick_tenant][pick_page] != '0 &&
      (4'(pins_q[pick_page]) < refs_total ||
       (choice_unpin && pins_q[pick_page] != '0 && 4'(pins_q[pick_page]) <= refs_total)) &&
      (choice_share_port ? rel_free && port_quiet && !choice_unpin : cmd_free && !share_wait_q);
  assign alloc_ok = cmd_free && !share_wait_q && spare_valid_i;
  assign share_ok = port_quiet && refs_total != '0 && refs_q[pick_tenant][pick_page] != 2'(CountMax);
  assign pin_ok = cmd_free && !share_wait_q && 4'(pins_q[pick_page]) < refs_total &&
      pins_q[pick_page] != 2'(CountMax);
  assign unpin_ok = cmd_free && !share_wait_q && pins_q[pick_page] != '0;
  assign legal = (choice == ChoiceAlloc && alloc_ok) || (choice == ChoiceShare && share_ok) ||
      (choice == ChoiceRelease && release_ok) || (choice == ChoicePin && pin_ok) ||
      (choice == ChoiceUnpin && unpin_ok);

  assign send_rel = choose && legal && choice == ChoiceRelease && choice_share_port;
  assign send_cmd = choose && legal && !send_rel;

  // operation sent on the command port
  always_comb begin
    next_uop = '0;
    next_uop.src = SRC_CMD;
    next_uop.tenant = tenant_t'(pick_tenant);
    next_uop.page = page_t'(pick_page);
    if (choice == ChoiceAlloc) begin
      next_uop.page = spare_page_i;
      next_uop.alloc = 1'b1;
      next_uop.fresh = spare_fresh_i;
      next_uop.ref_inc = 1'b1;
      next_uop.charge_inc = 1'b1;
    end else if (choice == ChoiceShare) begin
      next_uop.ref_inc = 1'b1;
      next_uop.charge_inc = 1'b1;
    end else if (choice == ChoiceRelease) begin
      next_uop.ref_dec = 1'b1;
      next_uop.charge_dec = 1'b1;
      next_uop.pin_dec = unpin_with_release;
    end else if (choice == ChoicePin) begin
      next_uop.pin_inc = 1'b1;
    end else begin
      next_uop.pin_dec = 1'b1;
    end
  end

  assign unpin_with_release = choice_unpin && pins_q[pick_page] != '0;
  assign alloc_page = page_idx_t'(spare_page_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q <= '0;
      pins_q <= '0;
      cmd_valid_q <= 1'b0;
      cmd_uop_q <= '0;
      rel_valid_q <= 1'b0;
      rel_uop_q <= '0;
      in_pipe_q <= '0;
      share_wait_q <= 1'b0;
      share_tenant_q <= '0;
      share_page_q <= '0;
    end else begin
      in_pipe_q <= in_pipe_q + 3'(cmd_issue) - 3'(uop_rsp_valid_i);
      if (cmd_issue) begin
        cmd_valid_q <= 1'b0;
      end
      if (rel_valid_q && rel_uop_ready_i) begin
        rel_valid_q <= 1'b0;
      end

      // a shared reference counts once its charge has found a place
      if (share_wait_q && uop_rsp_valid_i) begin
        share_wait_q <= 1'b0;
        if (uop_rsp_i.ok) begin
          refs_q[share_tenant_q][share_page_q] <= refs_q[share_tenant_q][share_page_q] + 2'd1;
        end
      end

      if (send_rel) begin
        rel_valid_q <= 1'b1;
        rel_uop_q <= '0;
        rel_uop_q.src <= SRC_REL;
        rel_uop_q.page <= page_t'(pick_page);
        rel_uop_q.tenant <= tenant_t'(pick_tenant);
        rel_uop_q.ref_dec <= 1'b1;
        rel_uop_q.charge_dec <= 1'b1;
        refs_q[pick_tenant][pick_page] <= refs_q[pick_tenant][pick_page] - 2'd1;
      end

      if (send_cmd) begin
        cmd_valid_q <= 1'b1;
        cmd_uop_q   <= next_uop;
      end
      if (send_cmd && choice == ChoiceAlloc) begin
        refs_q[pick_tenant][alloc_page] <= 2'd1;
      end
      if (send_cmd && choice == ChoiceShare) begin
        share_wait_q   <= 1'b1;
        share_tenant_q <= pick_tenant;
        share_page_q   <= pick_page;
      end
      if (send_cmd && choice == ChoiceRelease) begin
        refs_q[pick_tenant][pick_page] <= refs_q[pick_tenant][pick_page] - 2'd1;
      end
      if (send_cmd && (choice == ChoiceUnpin || (choice == ChoiceRelease && unpin_with_release))) begin
        pins_q[pick_page] <= pins_q[pick_page] - 2'd1;
      end
      if (send_cmd && choice == ChoicePin) begin
        pins_q[pick_page] <= pins_q[pick_page] + 2'd1;
      end
    end
  end

  assign spare_take_o = send_cmd && choice == ChoiceAlloc;
  assign evict_req_o = choose && choice == ChoiceAlloc && !spare_valid_i;

  assign uop_valid_o = cmd_valid_q;
  assign uop_o = cmd_uop_q;
  assign rel_uop_valid_o = rel_valid_q;
  assign rel_uop_o = rel_uop_q;

  // the rest of the command engine is idle
  assign cmd_ready_o = 1'b0;
  assign cpl_valid_o = 1'b0;
  assign cpl_o = '0;
  assign cmd_hold_o = '0;
  assign seq_release_valid_o = 1'b0;
  assign seq_release_o = '0;
  assign teardown_ready_o = 1'b0;
  assign teardown_done_o = 1'b0;
  assign lookup_valid_o = 1'b0;
  assign lookup_o = '0;
  assign lookup_done_pop_o = 1'b0;
  assign map_valid_o = 1'b0;
  assign map_o = '0;
  assign fence_valid_o = 1'b0;
  assign fence_seq_o = '0;
  assign page_hold_valid_o = 1'b0;
  assign page_hold_seq_o = '0;
  assign copy_valid_o = 1'b0;
  assign copy_o = '0;
  assign acct_tenant_o = '0;
  assign acct_valid_o = 1'b0;
  assign acct_delta_tenant_o = '0;
  assign acct_delta_o = '0;
  assign seq_valid_o = '0;
  assign seq_owner_o = '0;
  assign seq_spec_len_o = '0;
  assign anchor_we_o = 1'b0;
  assign anchor_seq_o = '0;
  assign anchor_o = '0;
  assign anchor_depth_o = '0;
  assign hold_o = '0;

`ifdef FORMAL
  // reach of the model
  always_comb begin
    if (rst_ni) begin
      cover (send_rel);
      cover (share_wait_q && uop_rsp_valid_i && uop_rsp_i.ok);
      cover (send_cmd && choice == ChoicePin);
      cover (send_cmd && choice == ChoiceRelease && unpin_with_release);
    end
  end
`endif

  logic unused;
  assign unused = ^{tenant_cfg_i, teardown_mask_i, cmd_valid_i, cmd_i, teardown_valid_i,
                    teardown_tenant_i, lookup_ready_i, lookup_done_valid_i, lookup_done_i,
                    lookup_charged_i, lookup_charged_id_i, lookup_stop_valid_i, lookup_stop_i,
                    rel_uop_rsp_valid_i, map_ready_i, map_rsp_valid_i, map_rsp_i, post_push_i,
                    post_seq_i, post_pop_i, post_count_i, map_write_issued_i, map_write_acked_i,
                    map_post_acked_i, fence_busy_i, copy_ready_i, copy_done_valid_i,
                    copy_done_error_i, acct_used_i, acct_pinned_i, acct_settled_i, excess_sum_i,
                    pool_i, pages_available_i, uop_rsp_i, NumSeqs, PostDepth};

endmodule
