`include "fk_assert.svh"

module fk_cmdq_rd
  import fk_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned IdxW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // host AXI4 read channels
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

    input logic   enable_i,
    input frame_t frame_i,

    // descriptor reads
    output logic                        desc_ready_o,
    input  logic                        desc_issue_i,
    input  logic       [TenantIdxW-1:0] desc_tenant_i,
    input  logic       [      IdxW-1:0] desc_index_i,
    input  host_addr_t                  desc_base_i,

    // token blocks for fk_rtree
    input  logic           tok_fetch_valid_i,
    output logic           tok_fetch_ready_o,
    input  tok_fetch_req_t tok_fetch_i,
    output logic           tok_data_valid_o,
    input  logic           tok_data_ready_i,
    output tok_fetch_rsp_t tok_data_o,

    // a descriptor has landed, with the error of any of its beats
    output logic                       land_valid_o,
    output logic                       land_error_o,
    output logic      [TenantIdxW-1:0] land_tenant_o,
    output logic      [      IdxW-1:0] land_index_o,
    output cmd_desc_t                  land_desc_o,
    output logic                       tok_error_o
);

  localparam int unsigned DescBeats = HostDescBeats;
  localparam int unsigned DescReads = 16;
  // both token blocks of every lookup, so a token read never waits for another lookup's
  localparam int unsigned TokReads = 2 * NumLookups;
  localparam int unsigned TokInDepth = 2;
  localparam int unsigned ReadCountW = $clog2(DescReads + 1);
  localparam int unsigned TokCountW = $clog2(TokReads + 1);
  localparam logic [HostIdW-1:0] DescId = HostIdW'(0);
  localparam logic [HostIdW-1:0] TokId = HostIdW'(1);
  localparam int unsigned TokSkidDepth = 2;
  localparam int unsigned TokSkidCountW = $clog2(TokSkidDepth + 1);

  // token fetches enter a queue whose ready is a register, to keep fk_rtree's arbiter off
  // the read address path
  logic tok_in_push;
  logic tok_issue;
  logic tok_in_valid;
  logic [$clog2(TokInDepth + 1)-1:0] tok_in_count_unused;
  tok_fetch_req_t tok_in;

  assign tok_in_push = tok_fetch_valid_i && tok_fetch_ready_o;

  fk_fifo #(
      .Width($bits(tok_fetch_req_t)),
      .Depth(TokInDepth),
      .AcceptOnPop(1'b0)
  ) u_tok_in (
      .clk_i,
      .rst_ni,
      .in_valid_i (tok_in_push),
      .in_ready_o (tok_fetch_ready_o),
      .in_data_i  (tok_fetch_i),
      .out_valid_o(tok_in_valid),
      .out_ready_i(tok_issue),
      .out_data_o (tok_in),
      .count_o    (tok_in_count_unused)
  );

  // read addresses, token fetches first
  logic ar_valid_q;
  logic [HostIdW-1:0] ar_id_q;
  host_addr_t ar_base_q;
  logic [IdxW+5:0] ar_offset_q;
  logic [7:0] ar_len_q;
  logic ar_free;
  logic desc_meta_ready;
  logic tok_meta_ready;
  logic desc_slot_free;

  assign ar_free = !ar_valid_q || host_arready_i;
  assign tok_issue = tok_in_valid && enable_i && ar_free && tok_meta_ready;
  assign desc_ready_o = ar_free && desc_meta_ready && !(tok_in_valid && tok_meta_ready) &&
      desc_slot_free;

  // descriptor reads in the open window only, at most the window's count
  localparam int unsigned DescCountW = $clog2(HostDescsMax + 1);

  logic desc_window_q;
  logic [DescCountW-1:0] desc_max_q;
  logic [DescCountW-1:0] desc_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_window_q <= 1'b0;
      desc_max_q <= DescCountW'(PeriodDescReads);
    end else begin
      desc_window_q <= host_open_cycle(frame_i, HostDescLead + 1);
      desc_max_q <= DescCountW'(host_open_descs(frame_i.period));
    end
  end

  assign desc_slot_free = desc_window_q && (desc_count != desc_max_q);

  // outside the window the count is held at zero
  fk_window_count #(
      .Width(DescCountW)
  ) u_desc_count (
      .clk_i,
      .rst_ni,
      .restart_i(!desc_window_q),
      .step_i   (desc_issue_i && desc_window_q),
      .limit_i  (desc_max_q),
      .count_o  (desc_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (tok_issue || desc_issue_i) begin
      ar_valid_q <= 1'b1;
    end else if (host_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_issue) begin
      ar_id_q <= TokId;
      ar_base_q <= tok_in.address;
      ar_offset_q <= '0;
      ar_len_q <= 8'(PageTokens * 4 / (HostDataW / 8) - 1);
    end else if (desc_issue_i) begin
      ar_id_q <= DescId;
      ar_base_q <= desc_base_i;
      ar_offset_q <= {desc_index_i, 6'b0};
      ar_len_q <= 8'(DescBeats - 1);
    end
  end

  assign host_arvalid_o = ar_valid_q;
  assign host_arid_o = ar_id_q;
  // the descriptor offset is added after the register, away from the tenant arbitration
  assign host_araddr_o = ar_base_q + host_addr_t'(ar_offset_q);
  assign host_arlen_o = ar_len_q;
  assign host_arsize_o = 3'($clog2(HostDataW / 8));
  assign host_arburst_o = 2'b01;

  // read metadata, in issue order per ID
  logic desc_meta_pop;
  logic desc_meta_valid;
  logic tok_meta_valid;
  logic [ReadCountW-1:0] desc_meta_count_unused;
  logic [TokCountW-1:0] tok_meta_count_unused;
  logic [TenantIdxW+IdxW-1:0] desc_meta;
  logic tok_meta_pop;
  logic [LookupW+BlockW-1:0] tok_meta;

  fk_fifo #(
      .Width(TenantIdxW + IdxW),
      .Depth(DescReads),
      .AcceptOnPop(1'b0)
  ) u_desc_meta (
      .clk_i,
      .rst_ni,
      .in_valid_i (desc_issue_i),
      .in_ready_o (desc_meta_ready),
      .in_data_i  ({desc_tenant_i, desc_index_i}),
      .out_valid_o(desc_meta_valid),
      .out_ready_i(desc_meta_pop),
      .out_data_o (desc_meta),
      .count_o    (desc_meta_count_unused)
  );

  fk_fifo #(
      .Width(LookupW + BlockW),
      .Depth(TokReads),
      .AcceptOnPop(1'b0)
  ) u_tok_meta (
      .clk_i,
      .rst_ni,
      .in_valid_i (tok_issue),
      .in_ready_o (tok_meta_ready),
      .in_data_i  ({tok_in.lookup, tok_in.block}),
      .out_valid_o(tok_meta_valid),
      .out_ready_i(tok_meta_pop),
      .out_data_o (tok_meta),
      .count_o    (tok_meta_count_unused)
  );

  // read data
  logic [DescBeats-2:0][HostDataW-1:0] desc_buf_q;
  logic [$clog2(DescBeats)-1:0] desc_beat_q;
  logic desc_err_q;
  logic [3:0][HostDataW-1:0] tok_buf_q;
  logic [1:0] tok_beat_q;
  logic tok_err_q;
  logic tok_out_q;
  logic r_take;
  logic r_desc;
  logic r_tok;
  logic r_error;

  // rready is a register, so it cannot look at the beat's ID. Token beats
  // that arrive while the token block before them is still presented wait
  // in a skid queue, and rready falls before the queue can overflow.
  typedef struct packed {
    logic [HostDataW-1:0] data;
    logic error;
    logic last;
  } tok_beat_t;

  logic rready_d;
  logic rready_q;
  logic tok_buf_free;
  logic tok_direct;
  logic tok_skid_push;
  logic tok_skid_ready;
  logic tok_skid_valid;
  logic tok_skid_pop;
  tok_beat_t tok_skid_in;
  tok_beat_t tok_skid_out;
  logic [TokSkidCountW-1:0] tok_skid_count;
  logic [TokSkidCountW:0] tok_skid_next;
  logic tok_write;
  tok_beat_t tok_beat;

  assign r_take = host_rvalid_i && rready_q;
  assign r_desc = r_take && (host_rid_i == DescId);
  assign r_tok = r_take && (host_rid_i == TokId);
  assign r_error = |host_rresp_i;

  // token beats, straight into the buffer when nothing waits
  assign tok_buf_free = !tok_out_q || tok_data_ready_i;
  assign tok_direct = r_tok && !tok_skid_valid && tok_buf_free;
  assign tok_skid_push = r_tok && !tok_direct;
  assign tok_skid_pop = tok_skid_valid && tok_buf_free;
  assign tok_skid_in = '{data: host_rdata_i, error: r_error, last: host_rlast_i};

  fk_fifo #(
      .Width($bits(tok_beat_t)),
      .Depth(TokSkidDepth),
      .AcceptOnPop(1'b0)
  ) u_tok_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (tok_skid_push),
      .in_ready_o (tok_skid_ready),
      .in_data_i  (tok_skid_in),
      .out_valid_o(tok_skid_valid),
      .out_ready_i(tok_skid_pop),
      .out_data_o (tok_skid_out),
      .count_o    (tok_skid_count)
  );

  assign tok_write = tok_direct || tok_skid_pop;
  assign tok_beat = tok_skid_valid ? tok_skid_out : tok_skid_in;

  // any beat taken this cycle counts as a token beat
  assign tok_skid_next = (TokSkidCountW + 1)'(tok_skid_count) + (TokSkidCountW + 1)'(rready_q) -
      (TokSkidCountW + 1)'(tok_skid_pop);
  assign rready_d = 32'(tok_skid_next) < TokSkidDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= rready_d;
    end
  end

  assign host_rready_o = rready_q;
  assign desc_meta_pop = r_desc && host_rlast_i;
  assign tok_meta_pop  = tok_write && tok_beat.last;
  assign land_valid_o  = desc_meta_pop;
  assign land_error_o  = desc_err_q || r_error;
  assign land_tenant_o = desc_meta[IdxW+:TenantIdxW];
  assign land_index_o  = desc_meta[IdxW-1:0];
  assign land_desc_o   = cmd_desc_t'({(DescBytes * 8 / 2)'(0), host_rdata_i, desc_buf_q});
  assign tok_error_o   = tok_meta_pop && (tok_err_q || tok_beat.error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q <= '0;
      desc_err_q  <= 1'b0;
      tok_beat_q  <= '0;
      tok_err_q   <= 1'b0;
      tok_out_q   <= 1'b0;
    end else begin
      if (r_desc) begin
        desc_beat_q <= host_rlast_i ? '0 : desc_beat_q + 1'b1;
        desc_err_q  <= !host_rlast_i && (desc_err_q || r_error);
      end
      if (tok_write) begin
        tok_beat_q <= tok_beat.last ? '0 : tok_beat_q + 1'b1;
        tok_err_q  <= !tok_beat.last && (tok_err_q || tok_beat.error);
      end
      if (tok_meta_pop) begin
        tok_out_q <= 1'b1;
      end else if (tok_data_ready_i) begin
        tok_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_desc && !host_rlast_i) begin
      desc_buf_q[desc_beat_q] <= host_rdata_i;
    end
    if (tok_write) begin
      tok_buf_q[tok_beat_q] <= tok_beat.data;
    end
    if (tok_meta_pop) begin
      tok_data_o.lookup <= tok_meta[BlockW+:LookupW];
      tok_data_o.block  <= tok_meta[BlockW-1:0];
      tok_data_o.error  <= tok_err_q || tok_beat.error;
    end
  end

  assign tok_data_valid_o  = tok_out_q;
  assign tok_data_o.tokens = tok_buf_q;

  `FK_ASSERT_HANDSHAKE(tok_fetch_hs, tok_fetch_valid_i, tok_fetch_ready_o, tok_fetch_i)
  `FK_ASSERT(r_expected, host_rvalid_i |-> (host_rid_i == DescId) || (host_rid_i == TokId))
  `FK_ASSERT(desc_expected, r_desc |-> desc_meta_valid)
  `FK_ASSERT(tok_expected, r_tok |-> tok_meta_valid)
  `FK_ASSERT(r_beat_kept, r_take |-> r_desc || tok_direct || (tok_skid_push && tok_skid_ready))
  `FK_ASSERT(tok_in_order, tok_direct |-> !tok_skid_valid)
  `FK_ASSERT(tok_buf_held, tok_out_q && !tok_data_ready_i |-> !tok_write)
  `FK_ASSERT(ar_held, host_arvalid_o && !host_arready_i |=> host_arvalid_o && $stable(host_araddr_o
                                                                                         ))
  `FK_ASSERT(one_read_source, !(tok_issue && desc_issue_i))
  `FK_ASSERT(desc_in_window, desc_issue_i |-> host_open_cycle(frame_i, HostDescLead))
  `FK_ASSERT(desc_off_slot_cycles, desc_issue_i |-> !host_slot_cycle(frame_i, HostDescLead))

endmodule
