// DECODE packets accepted while a command of their sequence remaps or releases its pages.
// Included in module tb.

// starts a command, sends a DECODE of the sequence once the command has passed its fence, and
// counts the cycles in which the job holds a context while its page requests are held
int unsigned race_held;
bit race_counting;

task automatic race_command(int unsigned opcode, int unsigned flags, int unsigned seq, int unsigned count,
                            int unsigned ctx_len, int unsigned seed, output int unsigned held);
  int unsigned index;
  cmd_desc_t desc;
  cpl_entry_t cpl;
  longint unsigned user_tag = {32'(0), 16'(opcode), 16'(seq)} ^ 64'h3c3c_0000_0000_0000;
  desc = make_desc(opcode, flags, seq, 0, count, 0, user_tag);
  submit(0, desc, index);
  @(posedge clk_i iff (u_dut.u_pgm.page_hold_valid_o && u_dut.u_pgm.page_hold_seq_o == seq_t'(seq)));
  send_decode(0, seq, 0, 0, ctx_len, 1'b0, ModeRandom, seed);
  race_held = 0;
  race_counting = 1'b1;
  fork
    while (race_counting) begin
      @(posedge clk_i);
`ifndef FK_GATE_LEVEL
      // a netlist keeps fk_sched's ports but not this internal name, so gate-level runs count none
      if (u_dut.u_sched.ctx_held != '0) race_held++;
`endif
    end
  join_none
  wait_cpl(0, index, cpl);
  race_counting = 1'b0;
  held = race_held;
  if (cpl.status != ST_OK) fail($sformatf("race: opcode %0d status 0x%02h", opcode, cpl.status));
  model_cmd(0, opcode, flags, seq, 0, count, 0, cpl);
endtask

// the testbench's copy of the page's K/V follows a page copy
task automatic shadow_copy(int unsigned from, int unsigned to, int unsigned tokens);
  for (int unsigned t = 0; t < tokens; t++) begin
    for (int c = 0; c < 4; c++) kv_shadow[shadow_key(to, 0, t, c)] = kv_shadow[shadow_key(from, 0, t, c)];
  end
  scale_shadow[longint'(to)*8] = scale_shadow[longint'(from)*8];
endtask

task automatic test_race();
  int unsigned shared_page;
  int unsigned copy;
  int unsigned draft;
  int unsigned held;

  start_block(1);
  standard_tenant(0, 1, 1024, 8);
  apply_settings();

  // sequence 120 maps 20 tokens, and its fork 121 shares the partly filled page
  cmd_expect(0, OP_OPEN, 0, 120, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, 120, 0, 20, ST_OK);
  preload(120, 0, 20, ModeRandom, 141);
  cmd_expect(0, OP_OPEN, 0, 121, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 120, 121, 0, ST_OK);
  shared_page = dut_page(120, 1);

  // APPEND 0 copies the shared page while a DECODE of 120 waits, then the fork lets it go
  race_command(OP_APPEND, 0, 120, 0, 20, 141, held);
  copy = dut_page(120, 1);
  if (copy == shared_page) fail("race: APPEND 0 left the shared page in place");
  shadow_copy(shared_page, copy, 4);
  $display("race: DECODE held for %0d cycles by a copying APPEND", held);
  if (held == 0) fail("race: the DECODE never waited for the copying APPEND");
  cmd_expect(0, OP_FREE, 0, 121, 0, 0, ST_OK);
  drain("copying APPEND");

  // A draft APPEND copies the page again, and COMMIT 0 restores it with a DECODE sent at its
  // fence. The COMMIT usually completes before the DECODE has arrived, so the held case is
  // reached in the unit tests, and here only the result is compared.
  cmd_expect(0, OP_OPEN, 0, 122, 0, 0, ST_OK);
  cmd_expect(0, OP_FORK, 0, 120, 122, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 120, 0, 3, ST_OK);
  draft = dut_page(120, 1);
  if (draft == copy) fail("race: the draft APPEND into a shared page made no copy");
  shadow_copy(copy, draft, 4);
  race_command(OP_COMMIT, 0, 120, 0, 20, 141, held);
  if (dut_page(120, 1) != copy) fail("race: COMMIT 0 did not restore the page");
  $display("race: DECODE held for %0d cycles by a rolled-back COMMIT", held);
  cmd_expect(0, OP_FREE, 0, 122, 0, 0, ST_OK);
  drain("rolled-back COMMIT");

  send_decode(0, 120, 0, 0, 20, 1'b0, ModeRandom, 141);
  drain("after the commands");
  if (sb.output_checks < 3) fail($sformatf("race: %0d outputs compared, expected 3", sb.output_checks));
  check_memory();
  check_page_counts();
  check_usage(0);
  cmd_expect(0, OP_FREE, 0, 120, 0, 0, ST_OK);
  cycles(200);
  check_page_counts();
  check_usage(0);
endtask
