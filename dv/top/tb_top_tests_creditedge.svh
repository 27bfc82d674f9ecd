// credit at the edges of a teardown and at the engine's last free job slots

localparam int unsigned EdgeTorn = 0;
localparam int unsigned EdgeSeq = 3;
localparam int unsigned EdgeFirst = 4;
localparam int unsigned EdgeSecond = 5;
localparam int unsigned EdgeThird = 1;
localparam int unsigned EdgePeriod = 258;

bit edge_write_done;
bit edge_stuck;

task automatic edge_setup();
  start_block(1);
  standard_tenant(EdgeTorn, 1, 256, 4);
  standard_tenant(EdgeThird, 1, 64, 2);
  standard_tenant(2, 1, 64, JobSlots / 2);
  standard_tenant(3, 1, 64, JobSlots / 2);
  standard_tenant(EdgeFirst, 1, 256, 2);
  standard_tenant(EdgeSecond, 1, 256, 2);
  apply_settings();
  u_hbm.set_ordering(1'b0, 1'b0);
  u_hbm.set_latency(1'b0, 200, 200, 200);
  cmd_expect(EdgeFirst, OP_OPEN, 0, 40, 0, 0, ST_OK);
  cmd_expect(EdgeFirst, OP_APPEND, 0, 40, 0, 16, ST_OK);
  preload(40, 0, 16, ModeRandom, 401);
  cmd_expect(EdgeSecond, OP_OPEN, 0, 50, 0, 0, ST_OK);
  cmd_expect(EdgeSecond, OP_APPEND, 0, 50, 0, 16, ST_OK);
  preload(50, 0, 16, ModeRandom, 402);
  for (int t = 2; t < 4; t++) begin
    cmd_expect(t, OP_OPEN, 0, 58 + t, 0, 0, ST_OK);
    cmd_expect(t, OP_APPEND, 0, 58 + t, 0, 16, ST_OK);
    preload(58 + t, 0, 16, ModeRandom, 403);
  end
  edge_stuck = 1'b0;
endtask

// a trial that left q_in or a teardown hanging is followed by a reset, so the other cases still run
task automatic edge_restart();
  $display("creditedge: reset after a hung trial");
  @(negedge clk_i);
  rst_ni = 1'b0;
  u_apb.abort();
  u_qsrc.flush();
  u_sink.flush();
  sb.expected.delete();
  cpl_store.delete();
  teardown_tenants = '0;
  cycles(5);
  u_sink.set_backpressure(100);
  edge_setup();
endtask

// The packet queued last is taken back with its expectation kept, so that it can be queued in a chosen
// cycle. It is presented without regard to credit.
function automatic fk_tb_packet edge_hold_back();
  fk_tb_packet p = u_qsrc.pending.pop_back();
  p.needs_credit = 1'b0;
  return p;
endfunction

function automatic int edge_status(int unsigned tag);
  return result_status.exists(int'(tag)) ? int'(result_status[int'(tag)]) : -1;
endfunction

task automatic edge_wait_results(string what, output bit done);
  int unsigned waited = 0;
  while ((sb.pending() != 0 || !u_qsrc.idle()) && waited < 20000) begin
    cycles(8);
    waited += 8;
  end
  done = sb.pending() == 0 && u_qsrc.idle();
  if (!done) begin
    fail($sformatf("%s: %0d results missing and q_in %s 20,000 cycles after att_out was released", what,
                   sb.pending(), u_qsrc.idle() ? "idle" : "still busy"));
    edge_stuck = 1'b1;
  end
endtask

task automatic edge_wait_teardown(string what, output bit done);
  bit [31:0] data;
  int unsigned polls = 0;
  do begin
    cycles(16);
    reg_read(RegStatus, data);
    polls++;
  end while (data[2] && polls < 1000);
  done = !data[2];
  if (!done) begin
    fail($sformatf("%s: STATUS.TEARDOWN_BUSY still set 16,000 cycles after att_out was released", what));
    edge_stuck = 1'b1;
    return;
  end
  void'(fk_teardown(EdgeTorn));
  teardown_tenants[EdgeTorn] = 1'b0;
  reg_read(RegErrStatus, data);
  if (!data[4]) fail($sformatf("%s: ERR_STATUS.TEARDOWN_DONE not set", what));
  reg_write(RegErrStatus, 32'h10);
  check_usage(EdgeTorn);
endtask

// an open sequence of the torn tenant and two DECODEs that hold its slots behind the stalled att_out
task automatic edge_hold_two(int unsigned seed, output int unsigned held[2]);
  cmd_expect(EdgeTorn, OP_OPEN, 0, EdgeSeq, 0, 0, ST_OK);
  cmd_expect(EdgeTorn, OP_APPEND, 0, EdgeSeq, 0, 32, ST_OK);
  preload(EdgeSeq, 0, 32, ModeRandom, seed);
  u_sink.set_backpressure(0);
  for (int i = 0; i < 2; i++) begin
    held[i] = next_tag;
    send_decode(EdgeTorn, EdgeSeq, 0, 0, 32 - i, 1'b0, ModeRandom, seed);
    sb.expected[int'(held[i])].any_status = 1'b1;
  end
  while (!u_qsrc.idle()) cycles(1);
  cycles(300);
endtask

function automatic void edge_held_status(string what, int unsigned held[2]);
  foreach (held[i]) begin
    int status = edge_status(held[i]);
    if (status != int'(ST_OK) && status != int'(ST_TORN_DOWN)) begin
      fail($sformatf("%s: held DECODE %0d answered 0x%02h, OK or TORN_DOWN expected", what, held[i], status));
    end
  end
endfunction

// (a) a header of the tenant presented from offset cycles after the APB setup cycle of its TEARDOWN write
task automatic edge_start_trial(int offset, int unsigned seed);
  string what = $sformatf("creditedge (a) offset %0d", offset);
  int unsigned held[2];
  int unsigned probe;
  fk_tb_packet p;
  longint signed setup;
  longint signed queue_at;
  int fell = -100;
  int status;
  int taken;
  bit done;

  edge_hold_two(seed, held);
  if (q_credit[EdgeTorn] !== 1'b1) fail($sformatf("%s: q_credit_o[%0d] low with 2 of 4 slots held", what, EdgeTorn));
  probe = next_tag;
  send_decode(EdgeTorn, EdgeSeq, 0, 0, 16, 1'b0, ModeRandom, seed + 1);
  sb.expected[int'(probe)].any_status = 1'b1;
  p = edge_hold_back();

  // the header and the APB write from one count of cycles, each acted on at a falling edge
  teardown_tenants[EdgeTorn] = 1'b1;
  fk_teardown_start(EdgeTorn);
  edge_write_done = 1'b0;
  @(negedge clk_i);
  setup = longint'(port_cycle) + 6;
  queue_at = setup + offset - 1;
  while (longint'(port_cycle) < setup + 16) begin
    if (longint'(port_cycle) == queue_at) u_qsrc.send(p);
    if (longint'(port_cycle) == setup) begin
      fork
        begin
          reg_write(RegTeardown, 32'h100 | EdgeTorn);
          edge_write_done = 1'b1;
        end
      join_none
    end
    if (longint'(port_cycle) >= setup && fell == -100 && q_credit[EdgeTorn] !== 1'b1) begin
      fell = int'(longint'(port_cycle) - setup);
    end
    @(negedge clk_i);
  end
  while (!edge_write_done) cycles(1);
  cycles(200);
  if (longint'(teardown_setup_at) != setup) begin
    fail($sformatf("%s: APB setup cycle %0d, planned %0d", what, teardown_setup_at, setup));
  end
  taken = hdr_cycle.exists(int'(probe)) ? int'(longint'(hdr_cycle[int'(probe)]) - setup) : -100;
  if (taken == -100) fail($sformatf("%s: header not taken 200 cycles after the write", what));

  // att_out released, every packet answered, the teardown ended
  u_sink.set_backpressure(100);
  edge_wait_results(what, done);
  if (done) edge_wait_teardown(what, done);
  status = edge_status(probe);
  $display("%s: header taken at %0d with credit %0d, status 0x%02h, longest wait inside %0d cycles; write taken at %0d, credit low from %0d (cycles from the APB setup cycle); held DECODEs 0x%02h 0x%02h",
           what, taken, hdr_credit.exists(int'(probe)) ? hdr_credit[int'(probe)] : 1'b0, status,
           hdr_wait.exists(int'(probe)) ? hdr_wait[int'(probe)] : 0, longint'(teardown_taken_at) - setup, fell,
           edge_status(held[0]), edge_status(held[1]));
  if (status != int'(ST_OK) && status != int'(ST_TORN_DOWN)) begin
    fail($sformatf("%s: header answered 0x%02h, OK or TORN_DOWN expected", what, status));
  end else if (hdr_credit.exists(int'(probe)) && !hdr_credit[int'(probe)] && status != int'(ST_TORN_DOWN)) begin
    fail($sformatf("%s: header taken without credit and answered 0x%02h", what, status));
  end
  if (hdr_wait.exists(int'(probe)) && hdr_wait[int'(probe)] > body_wait_limit) begin
    fail($sformatf("%s: TREADY low for %0d cycles inside the packet", what, hdr_wait[int'(probe)]));
  end
  edge_held_status(what, held);
endtask

task automatic edge_teardown_start();
  for (int offset = -4; offset <= 6 && !edge_stuck; offset++) edge_start_trial(offset, 411 + offset);
endtask

// (b) a header presented offset cycles from the end of a teardown, which att_out's release sets off
task automatic edge_end_trial(bit probe_on, int offset, int lead, int unsigned seed, output int rise_after,
                              output int presented);
  string what = probe_on ? $sformatf("creditedge (b) planned offset %0d", offset) : "creditedge (b) calibration";
  int unsigned held[2];
  int unsigned probe;
  fk_tb_packet p;
  bit [31:0] data;
  longint signed freed_at;
  longint signed rise = -1;
  int status;
  int taken = -100;
  bit done;

  rise_after = -1;
  presented = -100;
  edge_hold_two(seed, held);
  teardown_tenants[EdgeTorn] = 1'b1;
  fk_teardown_start(EdgeTorn);
  reg_write(RegTeardown, 32'h100 | EdgeTorn);
  cycles(300);
  if (q_credit[EdgeTorn] !== 1'b0) fail($sformatf("%s: q_credit_o[%0d] high during the teardown", what, EdgeTorn));
  reg_read(RegStatus, data);
  if (!data[2]) fail($sformatf("%s: the teardown ended while the tenant's results were held", what));
  if (probe_on) begin
    probe = next_tag;
    send_decode(EdgeTorn, EdgeSeq, 0, 0, 16, 1'b0, ModeRandom, seed + 1);
    sb.expected[int'(probe)].any_status = 1'b1;
    p = edge_hold_back();
  end

  // The teardown's frees keep to the lookup period (VERIFY_WAIT 256 + 2), so att_out is released at one
  // phase of it and the end falls in the same cycle of every trial. The header is queued from the same count.
  @(negedge clk_i);
  while ((port_cycle - reset_release_cycle) % EdgePeriod != 0) @(negedge clk_i);
  freed_at = longint'(port_cycle);
  u_sink.set_backpressure(100);
  while (longint'(port_cycle) < freed_at + 20000 &&
         (rise < 0 || (probe_on && longint'(port_cycle) < freed_at + lead + offset + 40))) begin
    if (probe_on && longint'(port_cycle) == freed_at + lead + offset - 1) u_qsrc.send(p);
    if (rise < 0 && q_credit[EdgeTorn] === 1'b1) rise = longint'(port_cycle);
    @(negedge clk_i);
  end
  if (rise < 0) fail($sformatf("%s: q_credit_o[%0d] still low 20,000 cycles after att_out was released", what, EdgeTorn));
  else rise_after = int'(rise - freed_at);
  edge_wait_results(what, done);
  if (done) edge_wait_teardown(what, done);
  if (!probe_on || rise < 0) return;

  // taken without credit only as TORN_DOWN, and with credit it meets a freed sequence
  presented = int'(freed_at + lead + offset - rise);
  if (hdr_cycle.exists(int'(probe))) taken = int'(longint'(hdr_cycle[int'(probe)]) - rise);
  status = edge_status(probe);
  $display("%s: credit back %0d cycles after the release; header presented at %0d, taken at %0d with credit %0d (cycles from the first with credit), status 0x%02h, longest wait inside %0d cycles; held DECODEs 0x%02h 0x%02h",
           what, rise_after, presented, taken, hdr_credit.exists(int'(probe)) ? hdr_credit[int'(probe)] : 1'b0, status,
           hdr_wait.exists(int'(probe)) ? hdr_wait[int'(probe)] : 0, edge_status(held[0]), edge_status(held[1]));
  if (taken == -100) begin
    fail($sformatf("%s: header not taken", what));
  end else if (!hdr_credit[int'(probe)] && status != int'(ST_TORN_DOWN)) begin
    fail($sformatf("%s: header taken without credit and answered 0x%02h, TORN_DOWN expected", what, status));
  end else if (hdr_credit[int'(probe)] && status != int'(ST_BAD_SEQ)) begin
    fail($sformatf("%s: header taken with credit after the teardown and answered 0x%02h, BAD_SEQ expected", what,
                   status));
  end
  if (hdr_wait.exists(int'(probe)) && hdr_wait[int'(probe)] > body_wait_limit) begin
    fail($sformatf("%s: TREADY low for %0d cycles inside the packet", what, hdr_wait[int'(probe)]));
  end
  edge_held_status(what, held);
endtask

// The first trial measures the cycles from the release to the credit's return, and each trial after
// takes its own measurement as the lead of the next, so the offsets reached are counted, not assumed.
task automatic edge_teardown_end();
  int lead;
  int presented;
  int rise_after;
  bit reached[int];
  int unsigned seed = 431;

  edge_end_trial(1'b0, 0, 0, seed, lead, presented);
  if (lead < 0 || edge_stuck) return;
  $display("creditedge (b): credit returns %0d cycles after att_out is released", lead);
  for (int offset = -6; offset <= 8 && !edge_stuck; offset++) begin
    seed++;
    edge_end_trial(1'b1, offset, lead, seed, rise_after, presented);
    if (presented != -100) reached[presented] = 1'b1;
    if (rise_after >= 0) lead = rise_after;
  end
  for (int offset = -4; offset <= 6 && !edge_stuck; offset++) begin
    if (!reached.exists(offset)) fail($sformatf("creditedge (b): no header was presented at offset %0d", offset));
  end
endtask

// one result leaves att_out for every count, and att_out is stalled again after the last
task automatic edge_release(int unsigned count, string what);
  int unsigned seen = 0;
  int unsigned waited = 0;
  @(negedge clk_i);
  u_sink.set_backpressure(100);
  while (seen < count && waited < 2000) begin
    @(negedge clk_i);
    waited++;
    if (att_out_tvalid && att_out_tready && att_out_tlast) begin
      seen++;
      if (seen == count) u_sink.set_backpressure(0);
    end
  end
  u_sink.set_backpressure(0);
  if (seen < count) fail($sformatf("%s: %0d of %0d results left att_out in 2,000 cycles", what, seen, count));
endtask

// every job slot held behind the stalled att_out by tenants 2 and 3, with DECODEs that pass or with
// DECODEs of a sequence that is not open, which hold their slots as well
task automatic edge_fill_slots(bit refused, string what, output bit full);
  int unsigned fill[$];
  int unsigned taken = 0;
  int unsigned waited = 0;

  u_sink.set_backpressure(0);
  for (int i = 0; i < int'(JobSlots); i++) begin
    fill.push_back(next_tag);
    if (refused) begin
      send_raw(2 + i % 2, header_fields(PKT_DECODE, 2 + i % 2, 0, 77, 0, 5, 0, take_tag()), 33, ST_BAD_SEQ);
    end else begin
      send_decode(2 + i % 2, 60 + i % 2, 0, 0, 16, 1'b0, ModeRandom, 403);
    end
  end
  while (!u_qsrc.idle() && waited < 5000) begin
    cycles(1);
    waited++;
  end
  cycles(50);
  foreach (fill[i]) if (hdr_cycle.exists(int'(fill[i]))) taken++;
  full = taken == JobSlots;
  if (!full) begin
    fail($sformatf("%s: %0d of %0d job slots taken in 5,000 cycles, while the header of tenant %0d waits with q_credit_o 0x%0h",
                   what, taken, JobSlots, u_qsrc.current == null ? -1 : int'(u_qsrc.current.tenant), q_credit));
  end else if (q_credit !== '0) begin
    fail($sformatf("%s: q_credit_o 0x%0h with every job slot held", what, q_credit));
  end
endtask

// (c) freed slots go to headers of three tenants that wait on q_in without credit
task automatic edge_slot_trial(int unsigned first_beats, int unsigned freed);
  string what = $sformatf("creditedge (c) %0d freed, first packets of %0d beats", freed, first_beats);
  int unsigned waiting[3];
  int unsigned tenants[3] = '{EdgeFirst, EdgeSecond, EdgeThird};
  int unsigned taken;
  int unsigned waited;
  int unsigned credit_faults = 0;
  longint signed full_from;
  bit full;
  bit done;

  edge_fill_slots(1'b0, what, full);
  if (!full) begin
    u_sink.set_backpressure(100);
    edge_wait_results(what, done);
    return;
  end

  // packets that take a slot without being refused by their headers
  for (int i = 0; i < 3; i++) begin
    waiting[i] = next_tag;
    if (i == 2) begin
      send_raw(tenants[i], header_fields(PKT_DECODE, tenants[i], 0, 77, 0, 5, 0, take_tag()), 33, ST_BAD_SEQ, 1'b0);
    end else if (first_beats == 33) begin
      send_decode(tenants[i], i == 0 ? 40 : 50, 0, 0, 16, 1'b0, ModeRandom, 401 + i);
      u_qsrc.pending[u_qsrc.pending.size()-1].needs_credit = 1'b0;
    end else begin
      send_raw(tenants[i], header_fields(PKT_DECODE, tenants[i], 0, i == 0 ? 40 : 50, 0, 16, 0, take_tag()),
               first_beats, ST_BAD_LENGTH, 1'b0);
    end
  end
  cycles(100);
  if (hdr_cycle.exists(int'(waiting[0]))) fail($sformatf("%s: a header was taken with every job slot held", what));

  // every tenant's credit low from the second cycle after the header that takes the last freed slot
  edge_release(freed, what);
  full_from = -1;
  for (int c = 0; c < 1500; c++) begin
    @(negedge clk_i);
    if (full_from < 0 && hdr_cycle.exists(int'(waiting[freed-1]))) begin
      full_from = longint'(hdr_cycle[int'(waiting[freed-1])]) + 2;
    end
    if (full_from >= 0 && longint'(port_cycle) >= full_from && q_credit !== '0) begin
      if (credit_faults < 4) begin
        fail($sformatf("%s: q_credit_o 0x%0h at cycle %0d, %0d cycles after the header that took the last free slot",
                       what, q_credit, port_cycle, longint'(port_cycle) - full_from + 2));
      end
      credit_faults++;
    end
  end
  taken = 0;
  foreach (waiting[i]) if (hdr_cycle.exists(int'(waiting[i]))) taken++;
  $display("%s: %0d of the waiting headers taken, at cycles %0d %0d %0d with credit %0d %0d %0d; longest waits inside %0d %0d %0d cycles",
           what, taken,
           hdr_cycle.exists(int'(waiting[0])) ? longint'(hdr_cycle[int'(waiting[0])]) : -1,
           hdr_cycle.exists(int'(waiting[1])) ? longint'(hdr_cycle[int'(waiting[1])]) : -1,
           hdr_cycle.exists(int'(waiting[2])) ? longint'(hdr_cycle[int'(waiting[2])]) : -1,
           hdr_credit.exists(int'(waiting[0])) ? hdr_credit[int'(waiting[0])] : 1'b0,
           hdr_credit.exists(int'(waiting[1])) ? hdr_credit[int'(waiting[1])] : 1'b0,
           hdr_credit.exists(int'(waiting[2])) ? hdr_credit[int'(waiting[2])] : 1'b0,
           hdr_wait.exists(int'(waiting[0])) ? hdr_wait[int'(waiting[0])] : 0,
           hdr_wait.exists(int'(waiting[1])) ? hdr_wait[int'(waiting[1])] : 0,
           hdr_wait.exists(int'(waiting[2])) ? hdr_wait[int'(waiting[2])] : 0);
  if (taken != freed) fail($sformatf("%s: %0d headers took %0d freed job slots", what, taken, freed));
  for (int i = 0; i < int'(freed); i++) begin
    if (!hdr_cycle.exists(int'(waiting[i]))) fail($sformatf("%s: header of tenant %0d not taken", what, tenants[i]));
  end
  if (credit_faults != 0) $display("%s: %0d cycles of credit high with every slot held", what, credit_faults);

  // one more slot for the header that still waits
  edge_release(1, what);
  waited = 0;
  while (!hdr_cycle.exists(int'(waiting[freed])) && waited < 1500) begin
    cycles(1);
    waited++;
  end
  if (!hdr_cycle.exists(int'(waiting[freed]))) begin
    fail($sformatf("%s: header of tenant %0d not taken after one more slot was freed", what, tenants[freed]));
  end
  u_sink.set_backpressure(100);
  edge_wait_results(what, done);
endtask

task automatic edge_last_slot();
  if (!edge_stuck) edge_slot_trial(2, 1);
  if (!edge_stuck) edge_slot_trial(3, 1);
  if (!edge_stuck) edge_slot_trial(4, 1);
  if (!edge_stuck) edge_slot_trial(33, 1);
  if (!edge_stuck) edge_slot_trial(2, 2);
endtask

// the slots held by packets that the sequence table refuses count as held slots do, so every slot
// can be taken with att_out stalled
task automatic test_refusedslots();
  bit full;
  bit done;

  credit_check_on = 1'b1;
  edge_setup();
  edge_fill_slots(1'b1, "refusedslots: slots held by refused DECODEs", full);
  u_sink.set_backpressure(100);
  edge_wait_results("refusedslots: slots held by refused DECODEs", done);
endtask

task automatic test_creditedge();
  longint unsigned first_cycle = port_cycle;
  credit_check_on = 1'b1;
  edge_setup();
  edge_teardown_start();
  if (edge_stuck) edge_restart();
  edge_teardown_end();
  if (edge_stuck) edge_restart();
  edge_last_slot();
  $display("creditedge: %s build, %0d cycles simulated", BuildName, port_cycle - first_cycle);
endtask
