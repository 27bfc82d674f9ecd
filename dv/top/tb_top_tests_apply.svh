// a JOB_LIMIT lowered through APPLY while a header of the tenant arrives

// Longest run of cycles with q_in_tready_o low inside an accepted packet. A DECODE admitted into the
// array reads its 32 Q beats through the query buffer's one port and holds q_in for 32 cycles, so two
// admissions in a row are allowed.
localparam int unsigned ApplyBodyBound = 64;
localparam int unsigned ApplyStall = 1000;
localparam int ApplyFirst = -4;
localparam int ApplyLast = 8;

// checks of one offset, in cycles from the setup cycle of the APPLY write
bit apply_watch;
int apply_offset;
longint unsigned apply_setup_cycle;
bit apply_setup_seen;
bit apply_done_seen;
longint unsigned apply_done_cycle;
int unsigned apply_tag;
bit apply_presented;
bit apply_taken;
longint unsigned apply_taken_cycle;
bit apply_credit_fell;
longint unsigned apply_credit_fall_cycle;
int unsigned apply_held;
int unsigned apply_full_cycles;
int unsigned apply_body_tag;
longint unsigned apply_body_start;
int unsigned apply_body_run;
int unsigned apply_body_longest;
bit apply_body_failed;
int unsigned apply_other_taken;
int unsigned apply_faults;
bit apply_tags[int];
bit apply_result_open;
logic [15:0] apply_result_tag;

function automatic longint apply_rel(longint unsigned cycle);
  return longint'(cycle) - longint'(apply_setup_cycle);
endfunction

function automatic void apply_fail(string rule);
  if (apply_faults < 6) begin
    fail($sformatf("applylimit offset %0d, cycle %0d: %s", apply_offset, apply_rel(port_cycle), rule));
  end
  apply_faults++;
endfunction

always @(posedge clk_i) begin
  if (rst_ni && apply_watch) begin
    automatic bit header = q_in_tvalid && !in_packet;
    automatic logic [7:0] tenant = q_in_tdata[23:16];

    // the APPLY write and the first read of APPLY.PENDING as 0
    if (psel && !penable && pwrite && paddr == RegApply) begin
      if (port_cycle != apply_setup_cycle) apply_fail("APPLY write not in the planned setup cycle");
      apply_setup_seen = 1'b1;
    end
    if (psel && penable && pready && !pwrite && paddr == RegApply && !prdata[0] && apply_setup_seen && !apply_done_seen) begin
      apply_done_seen  = 1'b1;
      apply_done_cycle = port_cycle;
    end
    if (apply_setup_seen && !apply_credit_fell && q_credit[0] !== 1'b1) begin
      apply_credit_fell = 1'b1;
      apply_credit_fall_cycle = port_cycle;
    end

    // Credit while the tenant holds its JOB_LIMIT, with a cycle of grace after a header. The copy is not
    // seen at the ports, so the lowered limit counts from the first read of APPLY.PENDING as 0.
    if (apply_full_cycles > 1 && q_credit[0] === 1'b1) begin
      apply_fail($sformatf(
                 "q_credit_o[0] high while tenant 0 holds %0d job slots and its JOB_LIMIT is %0d (credit is low while the tenant holds its JOB_LIMIT)",
                 apply_held, apply_done_seen ? 1 : 2));
    end

    // headers only with credit
    if (header && q_in_tready && tenant < NumTenants && q_credit[tenant] !== 1'b1 &&
        !credit_free_refusal(q_in_tdata, q_in_tlast)) begin
      apply_fail($sformatf(
                 "header of tenant %0d (tag %0d) taken while q_credit_o[%0d] is low (a header is accepted only with credit)",
                 tenant, q_in_tdata[111:96], tenant));
    end

    // the timed header
    if (header && q_in_tdata[111:96] == 16'(apply_tag)) begin
      if (!apply_presented && port_cycle != apply_setup_cycle + longint'(apply_offset)) begin
        apply_fail("timed header presented in another cycle than its offset");
      end
      apply_presented = 1'b1;
      if (q_in_tready && !apply_taken) begin
        apply_taken = 1'b1;
        apply_taken_cycle = port_cycle;
      end
    end
    if (header && q_in_tready && tenant == 1) apply_other_taken++;
    if (header && q_in_tready) begin
      apply_body_tag   = int'(q_in_tdata[111:96]);
      apply_body_start = port_cycle;
    end

    // TREADY inside a body
    if (in_packet && q_in_tvalid && !q_in_tready) begin
      apply_body_run++;
      if (apply_body_run > apply_body_longest) apply_body_longest = apply_body_run;
      if (apply_body_run > ApplyBodyBound && !apply_body_failed) begin
        apply_fail($sformatf(
                   "q_in_tready_o low for more than %0d cycles inside the packet of tag %0d, whose header was taken in cycle %0d, with att_out %s (an accepted body is taken at full rate)",
                   ApplyBodyBound, apply_body_tag, apply_rel(apply_body_start), att_out_tready ? "free" : "stalled"));
        apply_body_failed = 1'b1;
      end
    end else if (q_in_tvalid && q_in_tready) begin
      apply_body_run = 0;
      if (q_in_tlast) apply_body_failed = 1'b0;
    end

    // job slots of tenant 0
    if (header && q_in_tready && tenant == 0 && apply_tags.exists(int'(q_in_tdata[111:96]))) apply_held++;
    if (att_out_tvalid && att_out_tready) begin
      automatic logic [15:0] tag = apply_result_open ? apply_result_tag : att_out_tdata[111:96];
      if (!apply_result_open) apply_result_tag = tag;
      if (att_out_tlast && apply_tags.exists(int'(tag)) && apply_held != 0) apply_held--;
      apply_result_open = !att_out_tlast;
    end
    if (apply_held >= (apply_done_seen ? 1 : 2)) apply_full_cycles++;
    else apply_full_cycles = 0;
  end
end

task automatic apply_wait_cycle(longint unsigned cycle);
  while (port_cycle < cycle) @(negedge clk_i);
endtask

task automatic apply_offset_case(int offset);
  int unsigned waited;
  bit [31:0] data;
  longint unsigned setup;
  int unsigned first_tag;

  // one DECODE of tenant 0 held on a stalled att_out, JOB_LIMIT 2 active and 1 in the shadow
  u_sink.set_backpressure(0);
  reg_write(treg(0, TenJobLimit), 2);
  apply_settings();
  first_tag = next_tag;
  apply_tags.delete();
  apply_tags[int'(first_tag)] = 1'b1;
  send_decode(0, 10, 0, 0, 64, 1'b0, ModeRandom, 401);
  waited = 0;
  while (att_out_tvalid !== 1'b1 && waited < 5000) begin
    cycles(1);
    waited++;
  end
  if (att_out_tvalid !== 1'b1) fail($sformatf("applylimit offset %0d: the first DECODE's result never waited", offset));
  cycles(20);
  if (q_credit[0] !== 1'b1) fail($sformatf("applylimit offset %0d: q_credit_o[0] low with one slot held of 2", offset));
  reg_write(treg(0, TenJobLimit), 1);

  apply_offset = offset;
  apply_setup_seen = 1'b0;
  apply_done_seen = 1'b0;
  apply_presented = 1'b0;
  apply_taken = 1'b0;
  apply_credit_fell = 1'b0;
  apply_held = 1;
  apply_full_cycles = 0;
  apply_body_run = 0;
  apply_body_longest = 0;
  apply_body_failed = 1'b0;
  apply_other_taken = 0;
  apply_faults = 0;
  apply_result_open = 1'b0;
  apply_tag = (first_tag + 1) % 65536;
  apply_tags[int'(apply_tag)] = 1'b1;

  // the APPLY write and the header, both timed from one cycle count
  @(negedge clk_i);
  if (!u_qsrc.idle() || q_in_tvalid) fail($sformatf("applylimit offset %0d: q_in busy before the APPLY", offset));
  setup = port_cycle + 10;
  apply_setup_cycle = setup;
  apply_watch = 1'b1;
  fork
    begin
      apply_wait_cycle(setup - 1);
      @(posedge clk_i);
      reg_write(RegApply, 1);
      waited = 0;
      do begin
        reg_read(RegApply, data);
        waited++;
      end while (data[0] && waited < 5000);
      if (data[0]) fail($sformatf("applylimit offset %0d: APPLY.PENDING did not clear", offset));
    end
    begin
      apply_wait_cycle(setup + longint'(offset) - 1);
      send_decode(0, 10, 0, 0, 64, 1'b0, ModeRandom, 402 + offset);
      u_qsrc.pending[u_qsrc.pending.size()-1].needs_credit = 1'b0;
      send_decode(1, 20, 0, 0, 64, 1'b0, ModeRandom, 421 + offset);
      send_decode(1, 20, 0, 0, 64, 1'b0, ModeRandom, 441 + offset);
    end
  join

  // att_out stays stalled, and an accepted header's packet and the other tenant's packets must go in
  apply_wait_cycle(setup + ApplyStall);
  if (!apply_presented) apply_fail("timed header never presented");
  if (apply_taken && apply_other_taken != 2) begin
    apply_fail($sformatf(
               "%0d of tenant 1's 2 headers taken behind tenant 0's accepted packet with att_out stalled (tenant 1 is held back)",
               apply_other_taken));
  end

  // every result after att_out is released
  u_sink.set_backpressure(100);
  waited = 0;
  while ((sb.pending() != 0 || !u_qsrc.idle()) && waited < 20000) begin
    cycles(16);
    waited += 16;
  end
  if (sb.pending() != 0 || !u_qsrc.idle()) begin
    apply_fail($sformatf("%0d results missing 20,000 cycles after att_out was released", sb.pending()));
  end
  waited = 0;
  while (q_credit[0] !== 1'b1 && waited < 200) begin
    cycles(1);
    waited++;
  end
  if (q_credit[0] !== 1'b1) apply_fail("q_credit_o[0] still low 200 cycles after every result was taken");
  if (apply_held != 0) apply_fail($sformatf("%0d job slots of tenant 0 still counted after every result", apply_held));
  apply_watch = 1'b0;

  $display("applylimit: %s build, offset %0d: header %s, APPLY.PENDING read 0 in cycle %0d, q_credit_o[0] low from cycle %0d, longest TREADY wait in a body %0d cycles%s",
           BuildName, offset, apply_taken ? $sformatf("taken in cycle %0d", apply_rel(apply_taken_cycle)) : "not taken",
           apply_done_seen ? apply_rel(apply_done_cycle) : -1, apply_credit_fell ? apply_rel(apply_credit_fall_cycle) : -1,
           apply_body_longest, apply_faults > 6 ? $sformatf(", %0d faults in all", apply_faults) : "");
endtask

task automatic test_apply_limit();
  start_block(1);
  standard_tenant(0, 1, 256, 2);
  standard_tenant(1, 1, 256, 4);
  apply_settings();
  cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 10, 0, 64, ST_OK);
  preload(10, 0, 64, ModeRandom, 401);
  cmd_expect(1, OP_OPEN, 0, 20, 0, 0, ST_OK);
  cmd_expect(1, OP_APPEND, 0, 20, 0, 64, ST_OK);
  preload(20, 0, 64, ModeRandom, 421);
  for (int offset = ApplyFirst; offset <= ApplyLast; offset++) apply_offset_case(offset);
  check_memory();
endtask

task automatic run_apply_test(string name);
  longint unsigned first_cycle = port_cycle;
  case (name)
    "applylimit": test_apply_limit();
    default: fail($sformatf("unknown test %s", name));
  endcase
  $display("%s: %s build, %0d cycles simulated", name, BuildName, port_cycle - first_cycle);
endtask
