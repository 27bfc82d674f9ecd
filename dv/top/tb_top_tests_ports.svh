// result echo, job slots held to the result, error counters, FILL length refusals

// Job slots of the packets whose tags a test marks, from the header to the result's last beat. While a
// tenant holds its JOB_LIMIT of them its credit must be low, from slot_grace cycles after the header's cycle
// on. Credit may fall in the cycle after the header, so the grace is 1 where the fall itself is checked.
bit slot_watch;
int unsigned slot_grace = 1;
string slot_case;
int unsigned slot_full_edges[NumTenants];
bit slot_tags[int];
int unsigned slot_limit[NumTenants];
int unsigned slot_held[NumTenants];
int unsigned slot_taken[NumTenants];
int unsigned slot_faults;
bit result_open;
logic [15:0] result_tag;
logic [7:0] result_tenant;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    result_open <= 1'b0;
  end else begin
    if (slot_watch) begin
      for (int t = 0; t < int'(NumTenants); t++) begin
        if (slot_full_edges[t] > slot_grace && slot_held[t] >= slot_limit[t] && q_credit[t] === 1'b1) begin
          if (slot_faults < 4) begin
            fail($sformatf(
                 "%s: q_credit_o[%0d] high at cycle %0d, %0d cycles after the tenant reached its JOB_LIMIT of %0d with %0d slots",
                 slot_case,
                 t,
                 port_cycle,
                 slot_full_edges[t],
                 slot_limit[t],
                 slot_held[t]
                 ));
          end
          slot_faults++;
        end
      end
    end

    if (q_in_tvalid && q_in_tready && !in_packet && slot_tags.exists(int'(q_in_tdata[111:96]))) begin
      if (q_in_tdata[23:16] < NumTenants) begin
        slot_held[q_in_tdata[23:16]]++;
        slot_taken[q_in_tdata[23:16]]++;
      end
    end

    if (att_out_tvalid && att_out_tready) begin
      automatic logic [15:0] tag = result_open ? result_tag : att_out_tdata[111:96];
      automatic logic [7:0] tenant = result_open ? result_tenant : att_out_tdata[23:16];
      if (!result_open) begin
        result_tag <= tag;
        result_tenant <= tenant;
      end
      if (att_out_tlast && slot_tags.exists(int'(tag)) && tenant < NumTenants && slot_held[tenant] != 0) begin
        slot_held[tenant]--;
      end
      result_open <= !att_out_tlast;
    end

    for (int t = 0; t < int'(NumTenants); t++) begin
      if (slot_limit[t] != 0 && slot_held[t] >= slot_limit[t]) slot_full_edges[t]++;
      else slot_full_edges[t] = 0;
    end
  end
end

task automatic slot_mark(int unsigned tag);
  slot_tags[int'(tag)] = 1'b1;
endtask

task automatic wait_slot_taken(int unsigned tenant, int unsigned count, string what);
  int unsigned waited = 0;
  while (slot_taken[tenant] < count) begin
    cycles(1);
    waited++;
    if (waited > 5000) begin
      fail($sformatf("%s: header of tenant %0d not taken within 5,000 cycles", what, tenant));
      return;
    end
  end
endtask

// the result is taken, and the tenant's credit must come back
task automatic release_results(int unsigned tenant, string what);
  int unsigned waited = 0;
  u_sink.set_backpressure(100);
  drain(what);
  while (q_credit[tenant] !== 1'b1 && waited <= 200) begin
    cycles(1);
    waited++;
  end
  if (q_credit[tenant] !== 1'b1) begin
    fail($sformatf("%s: q_credit_o[%0d] still low 200 cycles after the results were taken", what, tenant));
  end
  if (slot_faults != 0) $display("%s: %0d cycles of credit high with every slot held", what, slot_faults);
  slot_faults = 0;
endtask

function automatic beat_t header_fields(bit [7:0] pkt_type, int unsigned tenant, int unsigned head, int unsigned seq,
                                        int unsigned position, int unsigned ctx_len, int unsigned block,
                                        int unsigned tag);
  q_hdr_t h = '0;
  beat_t header = '0;
  h.pkt_type = pkt_type;
  h.tenant = 8'(tenant);
  h.head = 8'(head);
  h.seq = 16'(seq);
  h.position = 16'(position);
  h.ctx_len = 16'(ctx_len);
  h.block = 16'(block);
  h.tag = 16'(tag);
  header[$bits(q_hdr_t)-1:0] = h;
  return header;
endfunction

task automatic test_ports_echo();
  beat_t header;

  start_block(1);
  standard_tenant(0, 1, 256, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 16, ST_OK);
  preload(3, 0, 16, ModeRandom, 301);

  // unused block of a DECODE, unused head and ctx_len of a FILL
  send_decode(0, 3, 0, 0, 16, 1'b0, ModeRandom, 301, 1'b1, 16'h1400);
  drain("decode with a block field");
  send_fill(0, 3, 0, ModeRandom, 302, ST_OK, 8'h34, 0, 16'h9e00);
  drain("fill with head and ctx_len fields");

  // every unused field with all bits set; an APPEND leaves block unused
  send_decode(0, 3, 0, 16'hffff, 16, 1'b0, ModeRandom, 301, 1'b1, 16'hffff);
  drain("decode with every unused field set");
  send_fill(0, 3, 0, ModeRandom, 303, ST_OK, 8'hff, 16'hffff, 16'hffff);
  drain("fill with every unused field set");
  send_decode(0, 3, 0, 15, 16, 1'b1, ModeRandom, 304, 1'b1, 16'hc3a5);
  drain("append with a block field");

  // packets refused by their headers alone
  header = header_fields(PKT_DECODE, 200, 8'h34, 3, 16'habcd, 16'h9e00, 16'h1400, take_tag());
  send_raw(200, header, 33, ST_BAD_ARG, 1'b0);
  header = header_fields(PKT_DECODE, 0, 0, 3, 16'h8001, 16'h9e00, 16'h1400, take_tag());
  send_raw(0, header, 33, ST_BAD_LENGTH);
  header = header_fields(PKT_FILL, 0, 8'h34, 3, 16'h5a5a, 16'h9e00, 16'h1400, take_tag());
  send_raw(0, header, 2 + 64 * heads, ST_BAD_POSITION);
  header = header_fields(8'h07, 0, 8'hb7, 3, 16'hffff, 16'hffff, 16'hffff, take_tag());
  send_raw(0, header, 33, ST_BAD_TYPE);

  // refused by the sequence table
  header = header_fields(PKT_DECODE, 0, 0, 77, 16'h4321, 5, 16'hfedc, take_tag());
  send_raw(0, header, 33, ST_BAD_SEQ);
  drain("refused packets");

  send_decode(0, 3, 0, 0, 16, 1'b0, ModeRandom, 305);
  drain("decode after the fills");
  check_memory();
endtask

task automatic test_ports_slothold();
  beat_t header;
  int unsigned tag;
  int unsigned waited;

  start_block(1);
  standard_tenant(0, 1, 256, 1);
  standard_tenant(1, 1, 256, 1);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 16, ST_OK);
  preload(3, 0, 16, ModeRandom, 311);
  cmd_expect(0, OP_OPEN, 0, 9, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 9, 0, 40, ST_OK);
  preload(9, 0, 40, ModeRandom, 312);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 20, 0, 16, ST_OK);
  preload(20, 0, 16, ModeRandom, 313);
  slot_limit[0] = 1;
  slot_limit[1] = 1;
  slot_grace = 2;
  slot_watch = 1'b1;

  // a DECODE that the sequence table refuses holds its slot until its result is taken
  slot_case = "slothold (a)";
  u_sink.set_backpressure(0);
  tag = take_tag();
  slot_mark(tag);
  header = header_fields(PKT_DECODE, 0, 0, 77, 0, 5, 0, tag);
  send_raw(0, header, 33, ST_BAD_SEQ);
  wait_slot_taken(0, 1, "slothold (a)");
  cycles(2000);
  if (att_out_tvalid !== 1'b1) fail("slothold (a): no result waits on att_out");
  if (sb.pending() != 1) fail("slothold (a): the result was taken while att_out_tready was low");
  release_results(0, "slothold (a)");

  // a FILL holds its slot past its write responses until its result is taken
  slot_case = "slothold (b)";
  u_hbm.write_latency = 1500;
  u_sink.set_backpressure(0);
  slot_mark(next_tag);
  send_fill(0, 9, 1, ModeRandom, 314, ST_OK);
  wait_slot_taken(0, 2, "slothold (b)");
  cycles(2600);
  if (u_hbm.b_queue.size() != 0) fail("slothold (b): write responses still due after 2,600 cycles");
  if (sb.pending() != 1) fail("slothold (b): the result was taken while att_out_tready was low");
  release_results(0, "slothold (b)");
  u_hbm.write_latency = 40;

  // two tenants at their limits with att_out stalled
  slot_case = "slothold (c)";
  u_sink.set_backpressure(0);
  slot_taken[0] = 0;
  slot_taken[1] = 0;
  slot_mark(next_tag);
  send_decode(0, 3, 0, 0, 16, 1'b0, ModeRandom, 315);
  slot_mark(next_tag);
  send_decode(1, 20, 0, 0, 16, 1'b0, ModeRandom, 316);
  tag = take_tag();
  slot_mark(tag);
  send_raw(0, header_fields(PKT_DECODE, 0, 0, 77, 0, 5, 0, tag), 33, ST_BAD_SEQ);
  tag = take_tag();
  slot_mark(tag);
  send_raw(1, header_fields(PKT_DECODE, 1, 0, 3, 0, 16, 0, tag), 33, ST_BAD_SEQ);
  slot_mark(next_tag);
  send_fill(0, 9, 1, ModeRandom, 317, ST_OK);
  slot_mark(next_tag);
  send_fill(1, 20, 0, ModeRandom, 318, ST_OK);
  cycles(3000);
  for (int t = 0; t < 2; t++) begin
    if (slot_taken[t] != 1) begin
      fail($sformatf("slothold (c): %0d headers of tenant %0d taken with att_out stalled and JOB_LIMIT 1",
                     slot_taken[t], t));
    end
  end
  release_results(0, "slothold (c)");
  release_results(1, "slothold (c)");

  // a two-beat packet takes the slot, and the next header of the tenant follows it at once
  slot_case = "slothold (d)";
  u_sink.set_backpressure(0);
  slot_taken[0] = 0;
  tag = take_tag();
  slot_mark(tag);
  send_raw(0, header_fields(PKT_DECODE, 0, 0, 3, 0, 16, 0, tag), 2, ST_BAD_LENGTH);
  slot_mark(next_tag);
  send_decode(0, 3, 0, 0, 16, 1'b0, ModeRandom, 319);
  cycles(1000);
  if (slot_taken[0] != 1) begin
    fail($sformatf("slothold (d): %0d headers of tenant 0 taken with att_out stalled and JOB_LIMIT 1", slot_taken[0]));
  end
  release_results(0, "slothold (d)");

  // packets whose headers alone show their refusal are taken without credit and hold no slot
  slot_case = "slothold (e)";
  u_hbm.write_latency = 1500;
  slot_taken[0] = 0;
  slot_mark(next_tag);
  send_fill(0, 9, 1, ModeRandom, 320, ST_OK);
  wait_slot_taken(0, 1, "slothold (e)");
  cycles(100);
  send_raw(0, header_fields(PKT_DECODE, 0, 0, 3, 0, 16'h9e00, 0, take_tag()), 33, ST_BAD_LENGTH, 1'b0);
  send_raw(0, header_fields(PKT_FILL, 0, 0, 9, 0, 0, 16'h1400, take_tag()), 2 + 64 * heads, ST_BAD_POSITION, 1'b0);
  send_raw(0, header_fields(8'h07, 0, 0, 3, 0, 16, 0, take_tag()), 33, ST_BAD_TYPE, 1'b0);
  send_raw(0, header_fields(PKT_DECODE, 0, heads, 3, 0, 16, 0, take_tag()), 33, ST_BAD_ARG, 1'b0);
  send_raw(0, header_fields(PKT_DECODE, 0, 0, NumSeqs, 0, 16, 0, take_tag()), 33, ST_BAD_SEQ, 1'b0);
  waited = 0;
  while (sb.pending() > 1 && waited < 1200) begin
    cycles(1);
    waited++;
  end
  if (sb.pending() > 1) fail("slothold (e): refused packets not answered while a FILL held the tenant's slot");
  if (slot_taken[0] != 1) fail("slothold (e): the FILL's slot was taken again");
  release_results(0, "slothold (e)");
  u_hbm.write_latency = 40;
  slot_watch = 1'b0;
  check_memory();
endtask

// credit falls in the cycle after a header that takes the last slot
task automatic test_ports_creditlag();
  start_block(1);
  standard_tenant(0, 1, 256, 1);
  standard_tenant(1, 1, 256, 2);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 16, ST_OK);
  preload(3, 0, 16, ModeRandom, 351);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 20, 0, 16, ST_OK);
  preload(20, 0, 16, ModeRandom, 352);
  slot_limit[0] = 1;
  slot_limit[1] = 2;
  slot_grace = 1;
  slot_case = "creditlag";
  slot_watch = 1'b1;
  for (int i = 0; i < 4; i++) begin
    slot_mark(next_tag);
    send_decode(0, 3, 0, 0, 16, 1'b0, ModeRandom, 353 + i);
    slot_mark(next_tag);
    send_decode(1, 20, 0, 0, 16, 1'b0, ModeRandom, 363 + i);
  end
  drain("decodes at the job limits");
  slot_watch = 1'b0;
  if (slot_faults != 0) $display("creditlag: %0d cycles of credit high with every slot held", slot_faults);
endtask

// cycles in which the host port and an HBM port both take an error response
int unsigned errors_met_read;
int unsigned errors_met_write;

always @(posedge clk_i) begin
  if (host_rvalid && host_rready && host_rresp == 2'(AxiSlverr) && hbm_error_beat()) errors_met_read++;
  if (host_bvalid && host_bready && host_bresp == 2'(AxiSlverr) && hbm_wr_bvalid && hbm_wr_bready &&
      hbm_wr_bresp == 2'(AxiSlverr)) begin
    errors_met_write++;
  end
end

// due cycle of a read that the host model holds until the test releases it
localparam longint unsigned PortsHeldDue = 64'hffff_ffff_ffff_ffff;

// Write responses are delayed by a million cycles, held in effect, and those of both memory models are
// released in one cycle.
localparam int unsigned PortsWriteHold = 1000000;

task automatic release_held_writes();
  foreach (u_hbm.b_queue[i]) begin
    if (u_hbm.b_queue[i].due > u_hbm.cycle + PortsWriteHold / 2) u_hbm.b_queue[i].due = u_hbm.cycle;
  end
  foreach (u_host.b_queue[i]) begin
    if (u_host.b_queue[i].due > u_host.cycle + PortsWriteHold / 2) u_host.b_queue[i].due = u_host.cycle;
  end
  u_hbm.delay_writes(0, 0, 0);
  u_host.delay_writes(0, 0, 0);
endtask

function automatic int unsigned held_hbm_writes();
  int unsigned count = 0;
  foreach (u_hbm.b_queue[i]) if (u_hbm.b_queue[i].due > u_hbm.cycle + PortsWriteHold / 2) count++;
  return count;
endfunction

task automatic release_held_reads(int unsigned count);
  foreach (u_host.rd_sched.bursts[i]) begin
    if (count != 0 && u_host.rd_sched.bursts[i].due == PortsHeldDue) begin
      u_host.rd_sched.bursts[i].due = u_host.cycle;
      count--;
    end
  end
endtask

function automatic bit hbm_error_beat();
  for (int l = 0; l < int'(NumLanes); l++) begin
    if (hbm_rd_rvalid[l] && hbm_rd_rready[l] && hbm_rd_rresp[l] == 2'(AxiSlverr)) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int unsigned held_host_writes();
  int unsigned count = 0;
  foreach (u_host.b_queue[i]) if (u_host.b_queue[i].due > u_host.cycle + PortsWriteHold / 2) count++;
  return count;
endfunction

function automatic int unsigned held_host_reads();
  int unsigned count = 0;
  foreach (u_host.rd_sched.bursts[i]) if (u_host.rd_sched.bursts[i].due == PortsHeldDue) count++;
  return count;
endfunction

task automatic test_ports_errcount();
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned read_errors;
  longint unsigned write_errors;
  int unsigned index;
  int unsigned prefix_index;
  int unsigned waited;
  cpl_entry_t cpl;
  bit [31:0] data;

  start_block(1);
  for (int unsigned t = 0; t < 6; t++) standard_tenant(t, 1, 256, 8);
  apply_settings();
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_latency(1'b0, 200, 200, 200);
  cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 3, 0, 64, ST_OK);
  preload(3, 0, 64, ModeRandom, 321);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 20, 0, 64, ST_OK);
  preload(20, 0, 64, ModeRandom, 322);
  reg_write(RegErrStatus, 32'h1f);
  reg_write(RegMemErrCount, 0);

  // every beat of block 2's four K/V bursts answers SLVERR, one burst a lane in the same cycles
  lo = kv_addr(Build, KvBase, heads, dut_page(3, 2), 0, 0, 0);
  read_errors = u_hbm.read_errors;
  u_hbm.inject_read_error(lo, lo + PageHeadBytes * heads, 1000);
  for (int i = 0; i < 3; i++) begin
    send_decode(0, 3, 0, 0, 64, 1'b0, ModeRandom, 321);
    sb.expected[int'(next_tag)-1].status = ST_MEM_ERROR;
    drain("decode with a read error");
  end
  u_hbm.inject_read_error(0, 0, 0);
  cycles(20);
  read_errors = u_hbm.read_errors - read_errors;
  $display("errcount: %s build, %0d HBM read bursts answered SLVERR for three DECODEs", BuildName, read_errors);
  if (read_errors != 12) fail($sformatf("errcount: %0d K/V bursts of block 2 failed, the case needs 12", read_errors));
  reg_expect(RegMemErrCount, 12, "MEM_ERR_COUNT after three DECODEs that fail on one block");
  reg_read(RegErrStatus, data);
  if (!data[0]) fail("errcount: ERR_STATUS.MEM_READ not set");

  // two tenants' DECODEs fail together; every failed burst counts
  reg_write(RegMemErrCount, 0);
  lo = kv_addr(Build, KvBase, heads, dut_page(3, 2), 0, 0, 0);
  hi = kv_addr(Build, KvBase, heads, dut_page(20, 2), 0, 0, 0);
  if (hi < lo) begin
    longint unsigned swap = lo;
    lo = hi;
    hi = swap;
  end
  hi += PageHeadBytes * heads;
  read_errors = u_hbm.read_errors;
  u_hbm.inject_read_error(lo, hi, 1000);
  send_decode(0, 3, 0, 0, 64, 1'b0, ModeRandom, 321);
  sb.expected[int'(next_tag)-1].status = ST_MEM_ERROR;
  send_decode(1, 20, 0, 0, 64, 1'b0, ModeRandom, 322);
  sb.expected[int'(next_tag)-1].status = ST_MEM_ERROR;
  drain("two tenants' read errors");
  u_hbm.inject_read_error(0, 0, 0);
  cycles(20);
  read_errors = u_hbm.read_errors - read_errors;
  $display("errcount: %s build, %0d HBM read bursts answered SLVERR for two tenants' DECODEs", BuildName,
           read_errors);
  if (read_errors < 8) fail($sformatf("errcount: only %0d bursts failed for two DECODEs", read_errors));
  reg_expect(RegMemErrCount, 32'(read_errors), "MEM_ERR_COUNT after two tenants' DECODEs fail together");

  // Two PREFIX token-block reads fail while a DECODE's K/V bursts do. The first is answered from the first
  // error beat of the K/V bursts and the second 12 cycles later, so their beats meet both ends of those bursts.
  reg_write(RegMemErrCount, 0);
  cmd_expect(0, OP_OPEN, 0, 50, 0, 0, ST_OK);
  cmd_expect(1, OP_OPEN, 0, 51, 0, 0, ST_OK);
  prompt_tokens(TokBase, 16, 341, 16, 341);
  prompt_tokens(TokBase + 64'h1000, 16, 342, 16, 342);
  u_host.hold_reads(TokBase, TokBase + 64'h2000);
  u_host.inject_read_error(TokBase, TokBase + 64'h2000, 2);
  submit(0, make_desc(OP_PREFIX, 0, 50, 0, 16, TokBase, 64'h5000), index);
  submit(1, make_desc(OP_PREFIX, 0, 51, 0, 16, TokBase + 64'h1000, 64'h5001), prefix_index);
  waited = 0;
  while (held_host_reads() < 2 && waited < 20000) begin
    cycles(8);
    waited += 8;
  end
  if (held_host_reads() < 2) fail("errcount: the token-block reads of the two PREFIX commands were not issued");
  lo = kv_addr(Build, KvBase, heads, dut_page(3, 2), 0, 0, 0);
  read_errors = u_hbm.read_errors;
  u_hbm.inject_read_error(lo, lo + PageHeadBytes * heads, 1000);
  send_decode(0, 3, 0, 0, 64, 1'b0, ModeRandom, 321);
  sb.expected[int'(next_tag)-1].status = ST_MEM_ERROR;
  waited = 0;
  while (!hbm_error_beat() && waited < 5000) begin
    cycles(1);
    waited++;
  end
  release_held_reads(1);
  cycles(12);
  release_held_reads(1);
  u_host.hold_reads(0, 0);
  drain("read errors on both memories");
  wait_cpl(0, index, cpl);
  if (cpl.status != ST_MEM_ERROR) fail($sformatf("errcount: PREFIX of tenant 0: status 0x%02h", cpl.status));
  wait_cpl(1, prefix_index, cpl);
  if (cpl.status != ST_MEM_ERROR) fail($sformatf("errcount: PREFIX of tenant 1: status 0x%02h", cpl.status));
  u_hbm.inject_read_error(0, 0, 0);
  u_host.inject_read_error(0, 0, 0);
  cycles(20);
  read_errors = u_hbm.read_errors - read_errors;
  reg_expect(RegMemErrCount, 32'(read_errors) + 2, "MEM_ERR_COUNT after token-block and K/V read errors together");
  check_usage(0);
  check_usage(1);

  // Two tenants' descriptor reads fail while a DECODE's K/V bursts do, released as the token reads were.
  // Each is a ring fault and a failed read.
  reg_write(RegMemErrCount, 0);
  reg_write(RegRingFaultCount, 0);
  u_host.hold_reads(SqBase + RingStride * 2, SqBase + RingStride * 4);
  u_host.inject_read_error(SqBase + RingStride * 2, SqBase + RingStride * 4, 2);
  submit(2, make_desc(OP_OPEN, 0, 40, 0, 0, 0, 64'h4002), index);
  submit(3, make_desc(OP_OPEN, 0, 41, 0, 0, 0, 64'h4003), index);
  waited = 0;
  while (held_host_reads() < 2 && waited < 20000) begin
    cycles(8);
    waited += 8;
  end
  if (held_host_reads() < 2) fail("errcount: the descriptor reads of tenants 2 and 3 were not issued");
  lo = kv_addr(Build, KvBase, heads, dut_page(3, 2), 0, 0, 0);
  read_errors = u_hbm.read_errors;
  u_hbm.inject_read_error(lo, lo + PageHeadBytes * heads, 1000);
  send_decode(0, 3, 0, 0, 64, 1'b0, ModeRandom, 321);
  sb.expected[int'(next_tag)-1].status = ST_MEM_ERROR;
  waited = 0;
  while (!hbm_error_beat() && waited < 5000) begin
    cycles(1);
    waited++;
  end
  release_held_reads(1);
  cycles(12);
  release_held_reads(1);
  u_host.hold_reads(0, 0);
  drain("descriptor and K/V read errors together");
  for (int unsigned t = 2; t < 4; t++) begin
    waited = 0;
    do begin
      cycles(16);
      waited += 16;
      reg_read(treg(t, TenRingStatus), data);
    end while (!data[1] && waited < 5000);
    if (!data[1]) fail($sformatf("errcount: RING_STATUS.FAULT of tenant %0d not set", t));
  end
  u_hbm.inject_read_error(0, 0, 0);
  u_host.inject_read_error(0, 0, 0);
  cycles(20);
  read_errors = u_hbm.read_errors - read_errors;
  reg_expect(RegRingFaultCount, 2, "RING_FAULT_COUNT after two descriptor read errors");
  $display("errcount: %s build, %0d cycles with error beats on the host and an HBM port together", BuildName,
           errors_met_read);
  if (errors_met_read == 0) fail("errcount: no host read error met an HBM read error in one cycle");
  reg_expect(RegMemErrCount, 32'(read_errors) + 2, "MEM_ERR_COUNT after descriptor and K/V read errors together");

  // Every burst of a FILL fails, and two tenants' completion writes fail. The responses are held and
  // released in one cycle, so the two ports answer errors in the same cycles.
  reg_write(RegWrErrCount, 0);
  reg_write(RegRingFaultCount, 0);
  u_host.delay_writes(CqBase + RingStride * 4, CqBase + RingStride * 6, PortsWriteHold);
  u_host.inject_write_error(CqBase + RingStride * 4, CqBase + RingStride * 6, 2);
  submit(4, make_desc(OP_OPEN, 0, 60, 0, 0, 0, 64'h6004), index);
  submit(5, make_desc(OP_OPEN, 0, 61, 0, 0, 0, 64'h6005), index);
  waited = 0;
  while (held_host_writes() < 2 && waited < 20000) begin
    cycles(8);
    waited += 8;
  end
  if (held_host_writes() < 2) fail("errcount: the completion writes of tenants 4 and 5 were not issued");
  lo = kv_addr(Build, KvBase, heads, dut_page(3, 0), 0, 0, 0);
  write_errors = u_hbm.write_errors;
  u_hbm.inject_write_error(lo, lo + PageHeadBytes * heads, 1000);
  u_hbm.delay_writes(lo, lo + PageHeadBytes * heads, PortsWriteHold);
  fill_fails = 1'b1;
  send_fill(0, 3, 0, ModeRandom, 323, ST_MEM_ERROR);
  fill_fails = 1'b0;
  waited = 0;
  while (held_hbm_writes() < PageHeadBytes * heads / (64 * 16) && waited < 5000) begin
    cycles(4);
    waited += 4;
  end
  release_held_writes();
  drain("fill and completion write errors together");
  for (int unsigned t = 4; t < 6; t++) begin
    waited = 0;
    do begin
      cycles(16);
      waited += 16;
      reg_read(treg(t, TenRingStatus), data);
    end while (!data[1] && waited < 5000);
    if (!data[1]) fail($sformatf("errcount: RING_STATUS.FAULT of tenant %0d not set", t));
  end
  u_hbm.inject_write_error(0, 0, 0);
  u_host.inject_write_error(0, 0, 0);
  cycles(20);
  write_errors = u_hbm.write_errors - write_errors;
  $display("errcount: %s build, %0d HBM write bursts answered SLVERR for one FILL", BuildName, write_errors);
  reg_expect(RegRingFaultCount, 2, "RING_FAULT_COUNT after two completion write errors");
  $display("errcount: %s build, %0d cycles with error responses on both write ports", BuildName, errors_met_write);
  if (errors_met_write == 0) fail("errcount: no host write error met an HBM write error in one cycle");
  reg_expect(RegWrErrCount, 32'(write_errors) + 2, "WR_ERR_COUNT after FILL and completion write errors together");
  reg_read(RegErrStatus, data);
  if (data[2:0] != 3'b111) fail($sformatf("errcount: ERR_STATUS 0x%02h, MEM_READ, MEM_WRITE and RING_FAULT expected", data));
endtask

task automatic test_ports_filllen();
  int unsigned lengths[$];
  int unsigned full;
  bit [31:0] data;

  start_block(1);
  full = 2 + 64 * heads;
  standard_tenant(0, 1, 256, 8);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 5, 0, 40, ST_OK);
  preload(5, 0, 40, ModeRandom, 331);

  // a DECODE of a wrong length first as the reference, then TLAST early and one to three beats late
  lengths = '{20, 3, full - 1, full + 1, full + 2, full + 3};
  foreach (lengths[i]) begin
    string what = $sformatf("%0d-beat %s", lengths[i], i == 0 ? "DECODE" : "FILL");
    reg_write(RegErrStatus, 32'h1f);
    reg_write(RegPktErrCount, 0);
    if (i == 0) send_raw(0, header_fields(PKT_DECODE, 0, 0, 5, 0, 40, 0, take_tag()), lengths[i], ST_BAD_LENGTH);
    else send_raw(0, header_fields(PKT_FILL, 0, 0, 5, 0, 0, 1, take_tag()), lengths[i], ST_BAD_LENGTH);
    drain(what);
    cycles(20);
    reg_expect(RegPktErrCount, 1, $sformatf("PKT_ERR_COUNT after a %s", what));
    reg_read(RegErrStatus, data);
    if (!data[3]) fail($sformatf("filllen: ERR_STATUS.PACKET not set by a %s", what));
  end

  // refusals back to back, found at the header, at the last beat and in the sequence table, each counted once
  reg_write(RegPktErrCount, 0);
  for (int k = 0; k < 4; k++) begin
    send_raw(0, header_fields(PKT_DECODE, 0, 0, 77, 0, 5, 0, take_tag()), 33, ST_BAD_SEQ);
    send_raw(0, header_fields(PKT_FILL, 0, 0, 5, 0, 0, 1, take_tag()), 3, ST_BAD_LENGTH);
    for (int i = 0; i < k; i++) send_raw(0, header_fields(PKT_DECODE, 0, 0, 5, 0, 40, 0, take_tag()), 1, ST_BAD_LENGTH);
    send_raw(0, header_fields(8'h07, 0, 0, 5, 0, 40, 0, take_tag()), 2, ST_BAD_TYPE);
  end
  drain("refusals back to back");
  cycles(20);
  reg_expect(RegPktErrCount, 18, "PKT_ERR_COUNT after 18 refusals back to back");

  // the stream stays in step and the page takes a whole FILL
  reg_write(RegPktErrCount, 0);
  send_fill(0, 5, 1, ModeRandom, 332, ST_OK);
  send_decode(0, 5, 0, 0, 40, 1'b0, ModeRandom, 333);
  drain("fill and decode after the refusals");
  reg_expect(RegPktErrCount, 0, "PKT_ERR_COUNT after packets that pass");
  check_memory();
endtask

task automatic run_ports_test(string name);
  longint unsigned first_cycle = port_cycle;
  credit_check_on = 1'b1;
  case (name)
    "echo": test_ports_echo();
    "slothold": test_ports_slothold();
    "errcount": test_ports_errcount();
    "filllen": test_ports_filllen();
    "creditlag": test_ports_creditlag();
    default: fail($sformatf("unknown test %s", name));
  endcase
  $display("%s: %s build, %0d cycles simulated", name, BuildName, port_cycle - first_cycle);
endtask
