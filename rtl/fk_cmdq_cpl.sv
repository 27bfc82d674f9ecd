`include "fk_assert.svh"

module fk_cmdq_cpl
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned IdxW = 12,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned BaseW = HostAddrW - 6,
    localparam int unsigned TenantIds = 2 ** TenantCmdIdW,
    localparam int unsigned NumIds = NumTenants * TenantIds
) (
    input logic clk_i,
    input logic rst_ni,

    // a command takes an id, and a local check may complete it at once
    input logic                start_i,
    input cmd_id_t             start_id_i,
    input logic     [IdxW-1:0] start_index_i,
    input logic     [    63:0] start_user_tag_i,
    input logic                local_i,
    input status_e             local_status_i,
    input logic                cpl_valid_i,
    input cmd_rsp_t            cpl_i,

    // ring state
    input logic [NumTenants-1:0]            hold_i,
    input logic [NumTenants-1:0][BaseW-1:0] cq_base_i,
    input logic [NumTenants-1:0][ IdxW-1:0] cq_alloc_i,
    input logic [NumTenants-1:0]            phase_i,

    // host AXI4 write channels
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
    input  logic [          1:0] host_bresp_i,

    // counter events of the ring logic
    output logic                     cpl_hold_o,
    output logic                     cpl_alloc_o,
    output logic    [TenantIdxW-1:0] cpl_tenant_o,
    output logic                     replay_o,
    output logic    [TenantIdxW-1:0] replay_tenant_o,
    output logic                     b_done_o,
    output logic                     b_error_o,
    output logic    [TenantIdxW-1:0] b_tenant_o,
    output logic                     id_release_o,
    output cmd_id_t                  id_release_id_o,
    output logic    [    NumIds-1:0] held_id_o
);

  localparam int unsigned OutstandingW = 3;
  localparam int unsigned IdIdxW = $clog2(NumIds);
  localparam int unsigned QueueCountW = $clog2(NumIds + 1);

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [TenantCmdIdW-1:0] own_id_t;
  typedef logic [IdIdxW-1:0] id_idx_t;

  function automatic tenant_idx_t id_tenant(cmd_id_t id);
    return tenant_idx_t'(id >> TenantCmdIdW);
  endfunction

  typedef struct packed {
    logic [IdxW-1:0] ring_index;
    logic [63:0] user_tag;
  } id_tag_t;

  typedef struct packed {
    status_e status;
    logic [15:0] hits;
    page_t anchor;
  } cpl_item_t;

  logic cpl_hold;
  logic cpl_alloc;
  logic replay_push;
  logic b_done;
  logic b_error;

  id_tag_t cpl_tag;
  id_idx_t tag_raddr;
  logic tag_read;

  fk_ram_1r1w #(
      .Width($bits(id_tag_t)),
      .Depth(NumIds)
  ) u_id_tags (
      .clk_i,
      .we_i   (start_i),
      .waddr_i(id_idx_t'(start_id_i)),
      .wdata_i({start_index_i, start_user_tag_i}),
      .re_i   (tag_read),
      .raddr_i(tag_raddr),
      .rdata_o(cpl_tag)
  );

  // completions, from fk_pgm, from the checks here or held ones again, queued by id
  logic cpl_fifo_valid;
  logic [QueueCountW-1:0] cpl_fifo_count_unused;
  logic cpl_pop;
  logic item_write;
  cmd_id_t cpl_push_id;
  cmd_id_t cpl_head_id;
  cpl_item_t cpl_push_item;
  cpl_item_t cpl_item;

  assign item_write = cpl_valid_i || local_i;

  always_comb begin
    if (cpl_valid_i) begin
      cpl_push_id   = cpl_i.id;
      cpl_push_item = '{status: cpl_i.status, hits: cpl_i.hits, anchor: cpl_i.anchor};
    end else begin
      cpl_push_id   = start_id_i;
      cpl_push_item = '{status: local_status_i, hits: '0, anchor: '1};
    end
  end

  fk_ram_1r1w #(
      .Width($bits(cpl_item_t)),
      .Depth(NumIds)
  ) u_id_items (
      .clk_i,
      .we_i   (item_write),
      .waddr_i(id_idx_t'(cpl_push_id)),
      .wdata_i(cpl_push_item),
      .re_i   (tag_read),
      .raddr_i(tag_raddr),
      .rdata_o(cpl_item)
  );

  // held completions go back into the queue once their ring has been set up again
  logic [NumTenants-1:0][TenantIds-1:0] held_id_q;
  logic [NumTenants-1:0] replay_ok;
  tenant_idx_t replay_tenant;
  own_id_t replay_own;
  cmd_id_t replay_id;

  for (genvar t = 0; t < NumTenants; t++) begin : g_replay_ok
    assign replay_ok[t] = (|held_id_q[t]) && !hold_i[t];
  end

  always_comb begin
    replay_tenant = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (replay_ok[t]) begin
        replay_tenant = tenant_idx_t'(t);
      end
    end
    replay_own = '0;
    for (int i = TenantIds - 1; i >= 0; i--) begin
      if (held_id_q[replay_tenant][i]) begin
        replay_own = own_id_t'(i);
      end
    end
  end

  assign replay_id   = {tenant_t'(replay_tenant), replay_own};
  assign replay_push = (|replay_ok) && !item_write;

  // every id is queued at most once, so the queue never holds more than the ids
  fk_fifo_ram #(
      .Width(CmdIdW),
      .Depth(NumIds)
  ) u_cpl_fifo (
      .clk_i,
      .rst_ni,
      .push_i     (item_write || replay_push),
      .push_data_i(item_write ? cpl_push_id : replay_id),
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
  cmd_id_t b_id;
  tenant_idx_t b_tenant;
  tenant_idx_t wr_tenant;
  logic wr_go;
  logic b_held;

  assign cpl_pop = cpl_fifo_valid && !wr_stage_q;
  assign tag_read = cpl_pop;
  assign tag_raddr = id_idx_t'(cpl_head_id);
  assign wr_tenant = id_tenant(wr_id_q);
  assign wr_go = wr_stage_q && (hold_i[wr_tenant] || (!aw_valid_q && !w_valid_q && b_meta_ready));
  assign cpl_hold = wr_go && hold_i[wr_tenant];
  assign cpl_alloc = wr_go && !hold_i[wr_tenant];
  assign b_tenant = id_tenant(b_id);
  assign b_held = b_done && (b_error || hold_i[b_tenant]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_id_q <= '0;
    end else begin
      if (cpl_hold) begin
        held_id_q[wr_tenant][own_id_t'(wr_id_q)] <= 1'b1;
      end
      if (b_held) begin
        held_id_q[b_tenant][own_id_t'(b_id)] <= 1'b1;
      end
      if (replay_push) begin
        held_id_q[replay_tenant][replay_own] <= 1'b0;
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
      aw_addr_q <= {cq_base_i[wr_tenant], 6'b0} + host_addr_t'({cq_alloc_i[wr_tenant], 4'b0});
      w_entry_q <= '{
          user_tag: cpl_tag.user_tag,
          anchor: cpl_item.anchor,
          hits: cpl_item.hits,
          reserved: '0,
          phase: phase_i[wr_tenant],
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
      .Width(CmdIdW),
      .Depth(2 ** OutstandingW),
      .AcceptOnPop(1'b0)
  ) u_b_meta (
      .clk_i,
      .rst_ni,
      .in_valid_i (cpl_alloc),
      .in_ready_o (b_meta_ready),
      .in_data_i  (wr_id_q),
      .out_valid_o(b_meta_valid),
      .out_ready_i(b_done),
      .out_data_o (b_id),
      .count_o    (b_meta_count_unused)
  );

  assign host_bready_o = b_meta_valid;
  assign b_done = host_bvalid_i && host_bready_o;
  assign b_error = |host_bresp_i;


  assign cpl_hold_o = cpl_hold;
  assign cpl_alloc_o = cpl_alloc;
  assign cpl_tenant_o = wr_tenant;
  assign replay_o = replay_push;
  assign replay_tenant_o = replay_tenant;
  assign b_done_o = b_done;
  assign b_error_o = b_error;
  assign b_tenant_o = b_tenant;
  assign id_release_o = b_done && !b_held;
  assign id_release_id_o = b_id;
  assign held_id_o = held_id_q;

  logic seq_hold_unused;
  assign seq_hold_unused = cpl_i.seq_hold;

  `FK_ASSERT(cpl_id_of_build, cpl_valid_i |-> 32'(cpl_i.id) < NumIds)
  `FK_ASSERT(b_expected, host_bvalid_i |-> b_meta_valid)
  `FK_ASSERT(one_item_source, !(cpl_valid_i && local_i))

endmodule
