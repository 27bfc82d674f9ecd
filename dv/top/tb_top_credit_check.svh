// credit at headers, TORN_DOWN answers and waits inside DECODE packets, from the ports alone

// A header that its fields do not refuse is taken only while its tenant's credit is high, or while a
// teardown of its tenant is open, from the TEARDOWN write taken on APB until the tenant's credit is high
// again after it has been low. One taken without credit must then be answered TORN_DOWN, or BAD_LENGTH,
// which comes first in the order of the packet checks. A TORN_DOWN answer needs a teardown open at the
// header or started before the result.
// Inside a DECODE packet TREADY may stay low for at most body_wait_limit cycles in a row, not counting
// cycles in which the HBM write port holds an address or data beat. The limit is twice the Q beats of all
// eight array contexts (8 x 32), because a Q read for an admission is the one known cause of such a wait.
bit credit_check_on;
int unsigned body_wait_limit = 512;
int unsigned credit_check_faults;
longint unsigned credit_check_headers;
longint unsigned credit_check_uncredited;
longint unsigned body_wait_longest;

typedef struct packed {
  longint unsigned cycle;
  logic [7:0] tenant;
  logic credit;
  logic alone;
  logic torn;
} credit_take_t;

credit_take_t credit_takes[int][$];

// open from a TEARDOWN write on; low once the tenant's credit has been low since, and closed when it is high again
bit [NumTenants-1:0] teardown_open;
bit [NumTenants-1:0] teardown_low;
longint unsigned teardown_setup_at;
longint unsigned teardown_taken_at;

// by tag, for directed tests
longint unsigned hdr_cycle[int];
bit hdr_credit[int];
int unsigned hdr_wait[int];
int unsigned result_status[int];

bit body_decode;
int body_tag;
int unsigned body_wait;
bit result_body;

function automatic void credit_fault(string text);
  credit_check_faults++;
  if (credit_check_faults <= 8) fail(text);
  else errors++;
endfunction

function automatic void credit_log_clear();
  hdr_cycle.delete();
  hdr_credit.delete();
  hdr_wait.delete();
  result_status.delete();
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    teardown_open = '0;
    teardown_low = '0;
    credit_takes.delete();
    body_decode = 1'b0;
    body_wait = 0;
    result_body = 1'b0;
  end else begin
    // teardown writes
    if (psel && !penable && pwrite && paddr == RegTeardown) teardown_setup_at = port_cycle;
    if (psel && penable && pready && pwrite && paddr == RegTeardown && !pslverr && pwdata[8] &&
        int'(pwdata[5:0]) < int'(NumTenants)) begin
      teardown_open[pwdata[5:0]] = 1'b1;
      teardown_low[pwdata[5:0]] = 1'b0;
      teardown_taken_at = port_cycle;
      foreach (credit_takes[tag]) begin
        for (int i = 0; i < credit_takes[tag].size(); i++) begin
          if (credit_takes[tag][i].tenant == 8'(pwdata[5:0])) credit_takes[tag][i].torn = 1'b1;
        end
      end
    end
    if (teardown_open != '0) begin
      automatic bit [NumTenants-1:0] credit_high = q_credit;
      teardown_open &= ~(teardown_low & credit_high);
      teardown_low = teardown_open & (teardown_low | ~credit_high);
    end

    // headers and waits inside packets
    if (q_in_tvalid && q_in_tready && !in_packet) begin
      automatic q_hdr_t h = q_hdr_t'(q_in_tdata[$bits(q_hdr_t)-1:0]);
      automatic credit_take_t take;
      body_tag = int'(h.tag);
      body_decode = h.pkt_type == PKT_DECODE;
      body_wait = 0;
      hdr_cycle[body_tag] = port_cycle;
      hdr_wait[body_tag] = 0;
      if (int'(h.tenant) < int'(NumTenants)) begin
        take.cycle = port_cycle;
        take.tenant = h.tenant;
        take.credit = q_credit[h.tenant[TenantW-1:0]] === 1'b1;
        take.alone = refused_by_fields(q_in_tdata, q_in_tlast);
        take.torn = teardown_open[h.tenant[TenantW-1:0]];
        hdr_credit[body_tag] = take.credit;
        credit_takes[body_tag].push_back(take);
        credit_check_headers++;
        if (!take.credit && !take.alone) begin
          credit_check_uncredited++;
          if (credit_check_on && !take.torn) begin
            credit_fault($sformatf(
                         "credit check: header of tenant %0d (tag %0d) taken at cycle %0d with q_credit_o low and no teardown of the tenant open",
                         h.tenant,
                         h.tag,
                         port_cycle
                         ));
          end
        end
      end
    end else if (in_packet && q_in_tvalid && !q_in_tready && body_decode &&
                 !(hbm_wr_awvalid && !hbm_wr_awready) && !(hbm_wr_wvalid && !hbm_wr_wready)) begin
      body_wait++;
      if (body_wait > hdr_wait[body_tag]) hdr_wait[body_tag] = body_wait;
      if (body_wait > body_wait_longest) body_wait_longest = body_wait;
      if (credit_check_on && body_wait == body_wait_limit + 1) begin
        credit_fault($sformatf(
                     "credit check: q_in_tready_o low for more than %0d cycles inside the DECODE with tag %0d (header at cycle %0d), cycle %0d",
                     body_wait_limit,
                     body_tag,
                     hdr_cycle[body_tag],
                     port_cycle
                     ));
      end
    end else if (q_in_tvalid && q_in_tready) begin
      body_wait = 0;
    end

    // results against the headers' credit and the teardowns
    if (att_out_tvalid && att_out_tready) begin
      if (!result_body) begin
        automatic int tag = int'(att_out_tdata[111:96]);
        automatic logic [7:0] status = att_out_tdata[15:8];
        result_status[tag] = int'(status);
        if (credit_takes.exists(tag) && credit_takes[tag].size() != 0) begin
          automatic credit_take_t take = credit_takes[tag].pop_front();
          if (credit_takes[tag].size() == 0) credit_takes.delete(tag);
          if (credit_check_on && !take.credit && !take.alone && (!(status inside {ST_TORN_DOWN, ST_BAD_LENGTH}) || !att_out_tlast)) begin
            credit_fault($sformatf(
                         "credit check: tag %0d of tenant %0d, taken at cycle %0d without credit, answered status 0x%02h, not TORN_DOWN or BAD_LENGTH",
                         tag,
                         take.tenant,
                         take.cycle,
                         status
                         ));
          end
          if (credit_check_on && status == ST_TORN_DOWN && !take.torn) begin
            credit_fault($sformatf(
                         "credit check: tag %0d of tenant %0d, taken at cycle %0d with credit %0d, answered TORN_DOWN with no teardown of the tenant open at its header or started before its result",
                         tag,
                         take.tenant,
                         take.cycle,
                         take.credit
                         ));
          end
        end
      end
      result_body <= !att_out_tlast;
    end
  end
end

function automatic void credit_check_report();
  $display("credit check: %0d headers, %0d taken without credit and not refused by their fields, longest wait inside a DECODE %0d cycles (limit %0d), %0d faults",
           credit_check_headers, credit_check_uncredited, body_wait_longest, body_wait_limit, credit_check_faults);
endfunction
