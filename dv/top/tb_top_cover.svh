// cover points on the ports and bench events

int unsigned cover_hits[string];

function automatic void cover_hit(string name);
  if (cover_hits.exists(name)) cover_hits[name]++;
  else cover_hits[name] = 1;
endfunction

localparam int unsigned CoverNames = 57;
string cover_name[CoverNames] = '{
    "decode_ok",
    "decode_append",
    "decode_append_page_start",
    "decode_masked_row",
    "decode_single_token",
    "four_decodes_one_tenant",
    "eight_tenants_active",
    "fill_accepted",
    "header_waits_for_credit",
    "body_stall",
    "result_backpressure",
    "result_bad_type",
    "result_bad_length",
    "result_bad_arg",
    "result_torn_down",
    "result_bad_seq",
    "result_bad_position",
    "result_shared_page",
    "result_mem_error",
    "command_speculative_append",
    "command_commit",
    "command_fork",
    "command_pin",
    "command_long_prefix",
    "completion_command_refused",
    "completion_ring_full",
    "completion_no_space",
    "completion_quota",
    "completion_aborted",
    "completion_mem_error",
    "hbm_read_error",
    "hbm_write_error",
    "host_read_error",
    "host_write_error",
    "hbm_read_interleaved",
    "hbm_write_backpressure",
    "hbm_every_lane_beat",
    "verify_read",
    "verify_data_at_limit",
    "verify_data_late",
    "sixteen_lookups_in_a_period",
    "verify_read_error",
    "token_reads_four_outstanding",
    "token_read_error",
    "same_token_block_twice",
    "header_token_write",
    "page_copy_read",
    "pages_free_held",
    "pages_evictable",
    "pages_pinned",
    "domain_shared",
    "tenant_irq",
    "error_irq",
    "apb_error",
    "teardown_started",
    "reset_in_traffic",
    "access_first_cycle_after_reset"
};

initial begin
  foreach (cover_name[i]) cover_hits[cover_name[i]] = 0;
end

final begin
  foreach (cover_name[i]) $display("cover: %s %0d", cover_name[i], cover_hits[cover_name[i]]);
end

// q_in headers and att_out result headers
logic cover_q_body;
logic cover_att_body;
logic cover_q_header;
logic cover_att_header;
q_hdr_t cover_q_hdr;
res_hdr_t cover_res_hdr;

assign cover_q_header = q_in_tvalid && q_in_tready && !cover_q_body;
assign cover_att_header = att_out_tvalid && att_out_tready && !cover_att_body;
assign cover_q_hdr = q_hdr_t'(q_in_tdata[$bits(q_hdr_t)-1:0]);
assign cover_res_hdr = res_hdr_t'(att_out_tdata[$bits(res_hdr_t)-1:0]);

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    cover_q_body   <= 1'b0;
    cover_att_body <= 1'b0;
  end else begin
    if (q_in_tvalid && q_in_tready) cover_q_body <= !q_in_tlast;
    if (att_out_tvalid && att_out_tready) cover_att_body <= !att_out_tlast;
  end
end

decode_ok :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    cover_att_header && cover_res_hdr.pkt_type == PKT_DECODE && cover_res_hdr.status == ST_OK && !att_out_tlast)
  cover_hit("decode_ok");
decode_append :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    cover_q_header && cover_q_hdr.pkt_type == PKT_DECODE && cover_q_hdr.flags[HdrFlagAppend])
  cover_hit("decode_append");
decode_append_page_start :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    cover_q_header && cover_q_hdr.pkt_type == PKT_DECODE && cover_q_hdr.flags[HdrFlagAppend] &&
    cover_q_hdr.position[3:0] == 4'd0)
  cover_hit("decode_append_page_start");
decode_masked_row :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    cover_q_header && cover_q_hdr.pkt_type == PKT_DECODE && cover_q_hdr.ctx_len == 0)
  cover_hit("decode_masked_row");
decode_single_token :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    cover_q_header && cover_q_hdr.pkt_type == PKT_DECODE && cover_q_hdr.ctx_len == 1)
  cover_hit("decode_single_token");
fill_accepted :
cover property (@(posedge clk_i) disable iff (!rst_ni) cover_q_header && cover_q_hdr.pkt_type == PKT_FILL)
  cover_hit("fill_accepted");
header_waits_for_credit :
cover property (@(posedge clk_i) disable iff (!rst_ni) q_in_tvalid && !q_in_tready && !cover_q_body)
  cover_hit("header_waits_for_credit");
body_stall :
cover property (@(posedge clk_i) disable iff (!rst_ni) q_in_tvalid && !q_in_tready && cover_q_body)
  cover_hit("body_stall");
result_backpressure :
cover property (@(posedge clk_i) disable iff (!rst_ni) att_out_tvalid && !att_out_tready)
  cover_hit("result_backpressure");

// many tenants sending, and one tenant's DECODEs of different sequences close together
localparam longint unsigned CoverWindow = 2000;
longint unsigned cover_tenant_header[NumTenants];
longint unsigned cover_decode_cycle[NumTenants][$];
int unsigned cover_decode_seq[NumTenants][$];
longint unsigned cover_q_cycle;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (cover_tenant_header[t]) begin
      cover_tenant_header[t] = 0;
      cover_decode_cycle[t].delete();
      cover_decode_seq[t].delete();
    end
  end else begin
    cover_q_cycle++;
    if (cover_q_header && cover_q_hdr.tenant < NumTenants) begin
      automatic int unsigned tenant = int'(cover_q_hdr.tenant);
      automatic int unsigned active = 0;
      automatic int unsigned sequences = 0;
      cover_tenant_header[tenant] = cover_q_cycle;
      foreach (cover_tenant_header[t]) begin
        if (cover_tenant_header[t] != 0 && cover_tenant_header[t] + CoverWindow > cover_q_cycle) active++;
      end
      if (active >= 8) cover_hit("eight_tenants_active");
      if (cover_q_hdr.pkt_type == PKT_DECODE) begin
        while (cover_decode_cycle[tenant].size() != 0 && cover_decode_cycle[tenant][0] + 300 < cover_q_cycle) begin
          void'(cover_decode_cycle[tenant].pop_front());
          void'(cover_decode_seq[tenant].pop_front());
        end
        cover_decode_cycle[tenant].push_back(cover_q_cycle);
        cover_decode_seq[tenant].push_back(int'(cover_q_hdr.seq));
        for (int k = 0; k < cover_decode_seq[tenant].size(); k++) begin
          automatic bit repeated = 1'b0;
          for (int j = 0; j < k; j++) if (cover_decode_seq[tenant][j] == cover_decode_seq[tenant][k]) repeated = 1'b1;
          if (!repeated) sequences++;
        end
        if (sequences >= 4) cover_hit("four_decodes_one_tenant");
      end
    end
  end
end

// error results, one cover point a status
localparam int unsigned ResultCodes = 8;
localparam logic [7:0] ResultCode[ResultCodes] = '{
    ST_BAD_TYPE,
    ST_BAD_LENGTH,
    ST_BAD_ARG,
    ST_TORN_DOWN,
    ST_BAD_SEQ,
    ST_BAD_POSITION,
    ST_SHARED_PAGE,
    ST_MEM_ERROR
};
string result_name[ResultCodes] = '{
    "result_bad_type",
    "result_bad_length",
    "result_bad_arg",
    "result_torn_down",
    "result_bad_seq",
    "result_bad_position",
    "result_shared_page",
    "result_mem_error"
};

for (genvar i = 0; i < ResultCodes; i++) begin : g_result_cover
  result_status :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_att_header && cover_res_hdr.status == ResultCode[i])
    cover_hit(result_name[i]);
end

// ring size, completion-ring head and sharing domain as written over the APB
int unsigned cover_cq_entries[NumTenants];
int unsigned cover_cq_written[NumTenants];
int unsigned cover_cq_head[NumTenants];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (cover_cq_entries[t]) begin
      cover_cq_entries[t] = 4;
      cover_cq_written[t] = 0;
      cover_cq_head[t] = 0;
    end
  end else if (psel && penable && pready && pwrite && !pslverr && paddr >= TenantBase &&
               int'(paddr - TenantBase) < (NumTenants << TenantStrideLog2)) begin
    automatic int unsigned tenant = int'(paddr - TenantBase) >> TenantStrideLog2;
    case (paddr[TenantStrideLog2-1:0])
      TenRingSize: begin
        cover_cq_entries[tenant] = 1 << pwdata[3:0];
        cover_cq_written[tenant] = 0;
        cover_cq_head[tenant] = 0;
      end
      TenCqHead: cover_cq_head[tenant] = int'(pwdata[15:0]);
      TenDomain: if (int'(pwdata[5:0]) != tenant) cover_hit("domain_shared");
      default:   ;
    endcase
  end
end

// descriptors read from the rings, and completion entries written to them
localparam longint unsigned CoverRingSpan = RingStride * NumTenants;
longint unsigned cover_host_open[1 << HostIdW][$];
int unsigned cover_host_beat[1 << HostIdW];
int unsigned cover_token_reads;
longint unsigned cover_host_aw_queue[$];

function automatic bit cover_in_sq(longint unsigned addr);
  return addr >= SqBase && addr < SqBase + CoverRingSpan;
endfunction

function automatic bit cover_in_cq(longint unsigned addr);
  return addr >= CqBase && addr < CqBase + CoverRingSpan;
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (cover_host_open[id]) cover_host_open[id].delete();
    foreach (cover_host_beat[id]) cover_host_beat[id] = 0;
    cover_token_reads = 0;
    cover_host_aw_queue.delete();
  end else begin
    if (host_arvalid && host_arready) begin
      automatic bit token = !cover_in_sq(longint'(host_araddr));
      if (token) begin
        foreach (cover_host_open[id]) begin
          for (int k = 0; k < cover_host_open[id].size(); k++) begin
            if (cover_host_open[id][k] == longint'(host_araddr)) cover_hit("same_token_block_twice");
          end
        end
      end
      cover_host_open[host_arid].push_back(longint'(host_araddr));
      if (token) cover_token_reads++;
      if (token && cover_token_reads >= 4) cover_hit("token_reads_four_outstanding");
    end
    if (host_rvalid && host_rready) begin
      if (cover_host_open[host_rid].size() != 0) begin
        automatic bit token = !cover_in_sq(cover_host_open[host_rid][0]);
        if (token && host_rresp != 2'b00 && host_rlast) cover_hit("token_read_error");
        if (!token && cover_host_beat[host_rid] == 0) begin
          cmd_desc_t desc;
          desc = '0;
          desc[127:0] = host_rdata;
          case (desc.opcode)
            OP_APPEND: if (desc.flags[CmdFlagSpeculative]) cover_hit("command_speculative_append");
            OP_COMMIT: cover_hit("command_commit");
            OP_FORK: cover_hit("command_fork");
            OP_PIN: cover_hit("command_pin");
            OP_PREFIX: if (desc.count >= 2048) cover_hit("command_long_prefix");
            default: ;
          endcase
        end
        if (host_rlast) begin
          if (token) cover_token_reads--;
          void'(cover_host_open[host_rid].pop_front());
        end
      end
      if (host_rresp != 2'b00) cover_hit("host_read_error");
      cover_host_beat[host_rid] = host_rlast ? 0 : cover_host_beat[host_rid] + 1;
    end
    if (host_awvalid && host_awready) cover_host_aw_queue.push_back(longint'(host_awaddr));
    if (host_wvalid && host_wready && cover_host_aw_queue.size() != 0) begin
      if (cover_in_cq(cover_host_aw_queue[0])) begin
        cpl_entry_t  entry;
        int unsigned tenant;
        entry  = cpl_entry_t'(host_wdata);
        tenant = int'((cover_host_aw_queue[0] - CqBase) / RingStride);
        case (entry.status)
          ST_NO_SPACE: cover_hit("completion_no_space");
          ST_QUOTA: cover_hit("completion_quota");
          ST_ABORTED: cover_hit("completion_aborted");
          ST_MEM_ERROR: cover_hit("completion_mem_error");
          ST_BAD_OPCODE, ST_BAD_SEQ, ST_BAD_STATE, ST_BAD_LENGTH, ST_PIN_BUDGET, ST_DRAFTS_PENDING, ST_BAD_ARG:
          cover_hit("completion_command_refused");
          default: ;
        endcase

        // the entry written into the last free place of the ring
        cover_cq_written[tenant]++;
        if ((cover_cq_written[tenant] + cover_cq_entries[tenant] - cover_cq_head[tenant]) % cover_cq_entries[tenant] ==
            cover_cq_entries[tenant] - 1) begin
          cover_hit("completion_ring_full");
        end
      end
      if (host_wlast) void'(cover_host_aw_queue.pop_front());
    end
    if (host_bvalid && host_bready && host_bresp != 2'b00) cover_hit("host_write_error");
  end
end

// HBM errors, interleaving, page copies and write back-pressure
logic [NumLanes-1:0] cover_r_open;
logic [NumLanes-1:0][HbmIdW-1:0] cover_r_id;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    cover_r_open <= '0;
    cover_r_id   <= '0;
  end else begin
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && hbm_rd_arlen[lane] != 8'd0 &&
          longint'(hbm_rd_araddr[lane]) >= HdrBase &&
          longint'(hbm_rd_araddr[lane]) < HdrBase + longint'(NumPages) * HeaderBytes) begin
        cover_hit("page_copy_read");
      end
      if (hbm_rd_rvalid[lane] && hbm_rd_rready[lane]) begin
        if (hbm_rd_rresp[lane] != 2'b00) cover_hit("hbm_read_error");
        if (cover_r_open[lane] && hbm_rd_rid[lane] != cover_r_id[lane]) cover_hit("hbm_read_interleaved");
        cover_r_open[lane] <= !hbm_rd_rlast[lane];
        cover_r_id[lane]   <= hbm_rd_rid[lane];
      end
    end
  end
end

hbm_every_lane_beat :
cover property (@(posedge clk_i) disable iff (!rst_ni) &(hbm_rd_rvalid & hbm_rd_rready))
  cover_hit("hbm_every_lane_beat");
hbm_write_error :
cover property (@(posedge clk_i) disable iff (!rst_ni) hbm_wr_bvalid && hbm_wr_bready && hbm_wr_bresp != 2'b00)
  cover_hit("hbm_write_error");
hbm_write_backpressure :
cover property (@(posedge clk_i) disable iff (!rst_ni) (hbm_wr_awvalid && !hbm_wr_awready) ||
    (hbm_wr_wvalid && !hbm_wr_wready))
  cover_hit("hbm_write_backpressure");
header_token_write :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    hbm_wr_awvalid && hbm_wr_awready && hbm_wr_awlen == 8'd0 && longint'(hbm_wr_awaddr) >= HdrBase &&
    longint'(hbm_wr_awaddr) < HdrBase + longint'(NumPages) * HeaderBytes &&
    (longint'(hbm_wr_awaddr) - HdrBase) % HeaderBytes == 0)
  cover_hit("header_token_write");

// verify reads: header beat 0 against the VERIFY_WAIT written over the APB
int unsigned cover_verify_wait;
longint unsigned cover_cycle;
longint unsigned cover_verify_ar[NumLanes][int];
longint unsigned cover_verify_window[$];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    cover_verify_wait = 256;
    foreach (cover_verify_ar[lane]) cover_verify_ar[lane].delete();
    cover_verify_window.delete();
  end else begin
    automatic int unsigned period = step_period(cover_verify_wait);
    cover_cycle++;
    if (psel && penable && pready && pwrite && !pslverr && paddr == RegVerifyWait) begin
      cover_verify_wait = int'(pwdata[9:0]);
    end
    while (cover_verify_window.size() != 0 && cover_verify_window[0] + period <= cover_cycle) begin
      void'(cover_verify_window.pop_front());
    end
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && hbm_rd_arlen[lane] == 8'd0 &&
          longint'(hbm_rd_araddr[lane]) >= HdrBase &&
          longint'(hbm_rd_araddr[lane]) < HdrBase + longint'(NumPages) * HeaderBytes &&
          (longint'(hbm_rd_araddr[lane]) - HdrBase) % HeaderBytes == 0) begin
        cover_verify_ar[lane][int'(hbm_rd_arid[lane])] = cover_cycle;
        cover_verify_window.push_back(cover_cycle);
        cover_hit("verify_read");
        if (cover_verify_window.size() >= 16) cover_hit("sixteen_lookups_in_a_period");
      end
      if (hbm_rd_rvalid[lane] && hbm_rd_rready[lane] && cover_verify_ar[lane].exists(int'(hbm_rd_rid[lane]))) begin
        automatic longint unsigned wait_cycles = cover_cycle - cover_verify_ar[lane][int'(hbm_rd_rid[lane])];
        automatic longint unsigned limit = longint'(period) - 2 - 21;
        if (wait_cycles == limit) cover_hit("verify_data_at_limit");
        if (wait_cycles > limit) cover_hit("verify_data_late");
        if (hbm_rd_rresp[lane] != 2'b00) cover_hit("verify_read_error");
        cover_verify_ar[lane].delete(int'(hbm_rd_rid[lane]));
      end
    end
  end
end

// registers, teardown and reset
// the 16 staged pages and the command spare stay FREE, so commands exhaust the pool at 17
pages_free_held :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    psel && penable && pready && !pwrite && paddr == RegPagesFree && prdata == NumLookups + 1)
  cover_hit("pages_free_held");
pages_evictable :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    psel && penable && pready && !pwrite && paddr == RegPagesEvictable && prdata != 0)
  cover_hit("pages_evictable");
pages_pinned :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    psel && penable && pready && !pwrite && paddr == RegPagesPinned && prdata != 0)
  cover_hit("pages_pinned");
apb_error :
cover property (@(posedge clk_i) disable iff (!rst_ni) psel && penable && pready && pslverr) cover_hit("apb_error");
tenant_irq :
cover property (@(posedge clk_i) disable iff (!rst_ni) irq != '0) cover_hit("tenant_irq");
error_irq :
cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(err_irq)) cover_hit("error_irq");
teardown_started :
cover property (@(posedge clk_i) disable iff (!rst_ni)
    psel && penable && pready && pwrite && !pslverr && paddr == RegTeardown && pwdata[8])
  cover_hit("teardown_started");

// transfers in progress: packets on either stream and AXI transactions not yet answered
int   cover_outstanding;
logic cover_busy;
logic cover_busy_q;
logic cover_rst_q;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    cover_outstanding = 0;
  end else begin
    if (host_arvalid && host_arready) cover_outstanding++;
    if (host_rvalid && host_rready && host_rlast) cover_outstanding--;
    if (host_awvalid && host_awready) cover_outstanding++;
    if (host_bvalid && host_bready) cover_outstanding--;
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane]) cover_outstanding++;
      if (hbm_rd_rvalid[lane] && hbm_rd_rready[lane] && hbm_rd_rlast[lane]) cover_outstanding--;
    end
    if (hbm_wr_awvalid && hbm_wr_awready) cover_outstanding++;
    if (hbm_wr_bvalid && hbm_wr_bready) cover_outstanding--;
  end
end

assign cover_busy = cover_outstanding != 0 || q_in_tvalid || att_out_tvalid || cover_q_body || cover_att_body;

always @(posedge clk_i) begin
  cover_rst_q  <= rst_ni;
  cover_busy_q <= cover_busy;
  if (cover_rst_q && !rst_ni && cover_busy_q) cover_hit("reset_in_traffic");
  if (!cover_rst_q && rst_ni && (psel || q_in_tvalid)) cover_hit("access_first_cycle_after_reset");
end
