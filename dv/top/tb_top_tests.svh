// top-level tests

bit feeding;

// releases reset and reads ID in the first cycle after it
task automatic release_reset_with_access();
  bit [31:0] data;
  bit slverr;
  rst_ni <= 1'b1;
  u_apb.read(RegId, data, slverr);
  if (slverr || data != BlockId) begin
    fail($sformatf("first-cycle read of ID after reset: 0x%08h slverr %0d", data, slverr));
  end
endtask

task automatic start_block(int unsigned head_count);
  release_reset_with_access();
  bring_up(head_count);
endtask

task automatic test_smoke();
  // the body runs as a process of its own, so a Verilator build compiles each test as a
  // separate function rather than all tests as one
  fork
    begin
      bit [31:0] data;
      bit sweep_seen;
      bit [31:0] build_value = (Build == BUILD_LARGE) ? 32'h0A04_1040 : 32'h8801_0E10;
      int unsigned past_tenants = int'(TenantBase) + NumTenants * 128;

      release_reset_with_access();
      reg_expect(RegBuild, build_value, "BUILD");

      // no credit and no stream acceptance until the sweep ends
      fork
        begin
          while (!sweep_seen) begin
            @(posedge clk_i);
            if (!sweep_seen && (q_credit != '0 || q_in_tready)) begin
              fail("credit or q_in TREADY high before STATUS.SWEEP_DONE");
              break;
            end
          end
        end
      join_none
      wait_sweep();
      sweep_seen = 1'b1;

      // reset values
      reg_expect(RegStatus, 32'h1, "STATUS after the sweep");
      reg_expect(RegHeads, 1, "HEADS");
      reg_expect(RegLowWatermark, 64, "LOW_WATERMARK");
      reg_expect(RegHighWatermark, 128, "HIGH_WATERMARK");
      reg_expect(RegVerifyWait, 256, "VERIFY_WAIT");
      reg_expect(RegLookupReserve, 16, "LOOKUP_RESERVE");
      reg_expect(RegDomainSplit, 0, "DOMAIN_SPLIT");
      reg_expect(RegErrStatus, 0, "ERR_STATUS");
      reg_expect(RegPagesFree, NumPages, "PAGES_FREE");
      reg_expect(RegPagesReferenced, 0, "PAGES_REFERENCED");
      reg_expect(RegPagesEvictable, 0, "PAGES_EVICTABLE");
      reg_expect(RegPagesPinned, 0, "PAGES_PINNED");
      reg_expect(treg(0, TenWeight), 1, "WEIGHT of tenant 0");
      reg_expect(treg(NumTenants - 1, TenDomain), NumTenants - 1, "DOMAIN of the last tenant");
      reg_expect(treg(3, TenJobLimit), 0, "JOB_LIMIT");
      reg_expect(treg(2, TenRingSize), 2, "RING_SIZE");
      reg_expect(treg(2, TenRingStatus), 1, "RING_STATUS");
      reg_expect(treg(2, TenSqHead), 0, "SQ_HEAD");
      if (q_credit != '0) fail("credit high while every JOB_LIMIT is 0");

      // read-write and reserved bits
      reg_write(RegKvBaseLo, 32'h1234_5fff);
      reg_expect(RegKvBaseLo, 32'h1234_5000, "KV_BASE_LO with bits 11:0 ignored");
      reg_write(RegKvBaseLo, 0);
      reg_write(RegHeads, 4);
      reg_expect(RegHeads, 4, "HEADS");
      reg_write(treg(5, TenWeight), 9);
      reg_expect(treg(5, TenWeight), 9, "shadow WEIGHT");

      // refused accesses
      reg_expect_error(1'b0, 16'h005c, 0, 4'h0, "undefined global address");
      reg_expect_error(1'b0, 16'h0002, 0, 4'h0, "unaligned address");
      reg_expect_error(1'b0, treg(0, 7'h20), 0, 4'h0, "undefined tenant offset");
      reg_expect_error(1'b0, past_tenants, 0, 4'h0, "address past the last tenant");
      reg_expect_error(1'b1, RegId, 32'h1, 4'hf, "write to ID");
      reg_expect_error(1'b1, RegHeads, 32'h2, 4'h3, "partial strobe");
      reg_expect_error(1'b1, RegHeads, 32'h0, 4'hf, "HEADS of 0");
      reg_expect_error(1'b1, RegHeads, 32'h9, 4'hf, "HEADS of 9");
      reg_expect_error(1'b1, RegDomainSplit, 32'h7, 4'hf, "DOMAIN_SPLIT of 7");
      reg_expect_error(1'b1, treg(1, TenWeight), 32'h0, 4'hf, "WEIGHT of 0");
      reg_expect_error(1'b1, treg(1, TenRingSize), 32'd13, 4'hf, "RING_SIZE of 13");
      reg_expect(RegHeads, 4, "HEADS after refused writes");

      // a second reset, with an access in its first cycle
      rst_ni <= 1'b0;
      cycles(3);
      release_reset_with_access();
      reg_expect(RegHeads, 1, "HEADS after the second reset");
      reg_expect(treg(5, TenWeight), 1, "WEIGHT after the second reset");
      wait_sweep();
    end
  join
endtask

task automatic test_ring();
  fork
    begin
      cpl_entry_t cpl;
      int unsigned index;
      bit [31:0] tail;

      start_block(1);
      standard_tenant(0, 1, 256, 4);
      standard_tenant(1, 1, 256, 4);
      apply_settings();
      setup_ring(0, 3, 1'b1);

      cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_OK);
      cmd_expect(0, OP_OPEN, 0, 5, 0, 0, ST_BAD_STATE);
      cmd_expect(0, OP_APPEND, 0, 5, 0, 40, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 6, 0, 1, ST_BAD_SEQ);
      cmd_expect(1, OP_APPEND, 0, 5, 0, 1, ST_BAD_SEQ);
      cmd_expect(0, 9, 0, 5, 0, 1, ST_BAD_OPCODE);
      check_usage(0);
      cycles(200);
      check_page_counts();
      cmd_expect(0, OP_FREE, 0, 5, 0, 0, ST_OK);
      check_usage(0);

      // the 8-entry ring wraps twice, so the phase flips
      for (int i = 0; i < 9; i++) begin
        cmd_expect(0, OP_OPEN, 0, 7, 0, 0, ST_OK);
        cmd_expect(0, OP_FREE, 0, 7, 0, 0, ST_OK);
      end

      // interrupt level follows the unconsumed entries
      submit(0, make_desc(OP_OPEN, 0, 8, 0, 0, 0, 77), index);
      do begin
        cycles(8);
        reg_read(treg(0, TenCqTail), tail);
      end while (tail[15:0] == 16'(cq_head[0]));
      cycles(2);
      if (irq[0] !== 1'b1) fail("irq_o[0] low with an unconsumed completion");
      wait_cpl(0, index, cpl);
      model_cmd(0, OP_OPEN, 0, 8, 0, 0, 0, cpl);
      cycles(4);
      if (irq[0] !== 1'b0) fail("irq_o[0] high after CQ_HEAD caught up");

      // no interrupt while disabled
      reg_write(treg(0, TenIrq), 0);
      irq_enabled[0] = 1'b0;
      submit(0, make_desc(OP_FREE, 0, 8, 0, 0, 0, 78), index);
      do begin
        cycles(8);
        reg_read(treg(0, TenCqTail), tail);
        if (irq[0] !== 1'b0) fail("irq_o[0] high while IRQ.ENABLE is clear");
      end while (tail[15:0] == 16'(cq_head[0]));
      wait_cpl(0, index, cpl);
      model_cmd(0, OP_FREE, 0, 8, 0, 0, 0, cpl);

      // two tenants at once
      cmd_expect(1, OP_OPEN, 0, 9, 0, 0, ST_OK);
      cmd_expect(1, OP_APPEND, 0, 9, 0, 100, ST_OK);
      cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 10, 0, 17, ST_OK);
      check_usage(0);
      check_usage(1);
      cmd_expect(1, OP_FREE, 0, 9, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 10, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
    end
  join
endtask

task automatic test_decode();
  fork
    begin
      int unsigned lengths[5] = '{1, 16, 17, 64, 100};
      bit [31:0] count;

      start_block(2);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();
      u_sink.set_backpressure(70);
      u_hbm.set_backpressure(80, 80, 80);
      packet_gap = 10;

      cmd_expect(0, OP_OPEN, 0, 3, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 3, 0, 100, ST_OK);
      preload(3, 0, 100, ModeRandom, 11);
      foreach (lengths[i]) begin
        for (int unsigned h = 0; h < 2; h++) send_decode(0, 3, h, 0, lengths[i], 1'b0, ModeRandom, 11);
      end
      drain("decode");

      // an appended token is written and used at once, then read back from HBM
      cmd_expect(0, OP_APPEND, 0, 3, 0, 1, ST_OK);
      send_decode(0, 3, 0, 100, 101, 1'b1, ModeRandom, 11);
      send_decode(0, 3, 1, 100, 101, 1'b1, ModeRandom, 11);
      drain("append");
      send_decode(0, 3, 0, 0, 101, 1'b0, ModeRandom, 11);
      send_decode(0, 3, 1, 0, 101, 1'b0, ModeRandom, 11);
      drain("after append");

      // refused packets
      send_decode(0, 3, 0, 0, 102, 1'b0, ModeRandom, 11);
      send_decode(0, 3, 2, 0, 10, 1'b0, ModeRandom, 11);
      send_decode(0, 4, 0, 0, 10, 1'b0, ModeRandom, 11);
      drain("refused");
      reg_read(RegPktErrCount, count);
      if (count != 3) fail($sformatf("PKT_ERR_COUNT %0d, expected 3", count));
      check_memory();
      cycles(100);
      check_page_counts();
    end
  join
endtask

task automatic test_accuracy();
  fork
    begin
      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();

      // single token
      cmd_expect(0, OP_OPEN, 0, 10, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 10, 0, 1, ST_OK);
      preload(10, 0, 1, ModeRandom, 21);
      send_decode(0, 10, 0, 0, 1, 1'b0, ModeRandom, 21);

      // context length 0
      cmd_expect(0, OP_OPEN, 0, 11, 0, 0, ST_OK);
      send_decode(0, 11, 0, 0, 0, 1'b0, ModeRandom, 22);

      // rescale underflow: token 20 scores far above the first page
      cmd_expect(0, OP_OPEN, 0, 12, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 12, 0, 32, ST_OK);
      preload(12, 0, 32, ModeUnderflow, 23);
      send_decode(0, 12, 0, 0, 32, 1'b0, ModeUnderflow, 23);

      // partly filled last page
      cmd_expect(0, OP_OPEN, 0, 13, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 13, 0, 40, ST_OK);
      preload(13, 0, 40, ModeRandom, 24);
      send_decode(0, 13, 0, 0, 40, 1'b0, ModeRandom, 24);
      send_decode(0, 13, 0, 0, 33, 1'b0, ModeRandom, 24);

      // group sums that cancel to 2^-5
      cmd_expect(0, OP_OPEN, 0, 14, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 14, 0, 2, ST_OK);
      preload(14, 0, 2, ModeCancel, 25);
      send_decode(0, 14, 0, 0, 2, 1'b0, ModeCancel, 25);

      // large scores
      cmd_expect(0, OP_OPEN, 0, 15, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 15, 0, 48, ST_OK);
      preload(15, 0, 48, ModeLarge, 26);
      send_decode(0, 15, 0, 0, 48, 1'b0, ModeLarge, 26);
      send_decode(0, 15, 0, 0, 20, 1'b0, ModeLarge, 26);
      drain("accuracy");

      // each case alone
      send_decode(0, 13, 0, 0, 40, 1'b0, ModeRandom, 24);
      drain("partial page alone");
      send_decode(0, 14, 0, 0, 2, 1'b0, ModeCancel, 25);
      drain("cancellation alone");
      send_decode(0, 12, 0, 0, 32, 1'b0, ModeUnderflow, 23);
      drain("underflow alone");
    end
  join
endtask

task automatic test_drafts();
  fork
    begin
      start_block(1);
      standard_tenant(0, 1, 1024, 16);
      apply_settings();
      u_hbm.set_backpressure(90, 60, 60);

      cmd_expect(0, OP_OPEN, 0, 20, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 20, 0, 12, ST_OK);
      preload(20, 0, 12, ModeRandom, 31);

      // eight drafts decoded back to back, crossing into a new page at 16
      cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 20, 0, 8, ST_OK);
      for (int unsigned p = 12; p < 20; p++) send_decode(0, 20, 0, p, p + 1, 1'b1, ModeRandom, 31);
      drain("drafts");
      cmd_expect(0, OP_COMMIT, 0, 20, 0, 5, ST_OK);
      send_decode(0, 20, 0, 0, 17, 1'b0, ModeRandom, 31);
      drain("after commit");

      // a second round rolled back
      cmd_expect(0, OP_APPEND, 1 << CmdFlagSpeculative, 20, 0, 8, ST_OK);
      for (int unsigned p = 17; p < 25; p++) send_decode(0, 20, 0, p, p + 1, 1'b1, ModeRandom, 37);
      drain("second drafts");
      cmd_expect(0, OP_COMMIT, 0, 20, 0, 0, ST_OK);
      send_decode(0, 20, 0, 0, 17, 1'b0, ModeRandom, 31);
      drain("after rollback");
      cycles(200);
      check_page_counts();
      check_usage(0);
    end
  join
endtask

task automatic prompt_tokens(longint unsigned address, int unsigned count, int unsigned seed, int unsigned diverge_at,
                             int unsigned other_seed);
  fk_tok_clear();
  for (int i = 0; i < int'(count); i += 4) begin
    host_beat_t line = '0;
    for (int k = 0; k < 4; k++) begin
      if (i + k < int'(count)) begin
        bit [31:0] token = mix32(
            ((i + k) < int'(diverge_at) ? seed : other_seed) * 131071 + 32'(i + k)
        ) & 32'h000f_ffff;
        line[32*k+:32] = token;
        fk_tok_set(i + k, int'(token));
      end
    end
    u_host.poke(address + 4 * i, line);
  end
endtask

task automatic run_prefix(int unsigned tenant, int unsigned seq, int unsigned count, longint unsigned address,
                          int unsigned want_hits, output cpl_entry_t cpl);
  run_cmd(tenant, OP_PREFIX, 0, seq, 0, count, address, cpl);
  if (cpl.status != ST_OK) fail($sformatf("PREFIX seq %0d: status 0x%02h", seq, cpl.status));
  if (cpl.hits != 16'(want_hits)) fail($sformatf("PREFIX seq %0d: %0d hits, expected %0d", seq, cpl.hits, want_hits));
endtask

task automatic check_header_tokens(int unsigned seq, int unsigned block, longint unsigned address, int unsigned count);
  beat_t header = u_hbm.peek(HdrBase + longint'(dut_page(seq, block)) * HeaderBytes);
  for (int i = 0; i < 16; i++) begin
    int unsigned index = block * 16 + i;
    bit [127:0] line = u_host.peek(address + 4 * index);
    bit [31:0] want = (index < count) ? line[32*(index%4)+:32] : 32'h0;
    if (header[32*i+:32] != want) begin
      fail($sformatf(
           "header of seq %0d block %0d token %0d: 0x%08h, expected 0x%08h", seq, block, i, header[32*i+:32], want));
      return;
    end
  end
endtask

task automatic test_prefix();
  fork
    begin
      cpl_entry_t cpl;
      longint unsigned prompt_a = TokBase;
      longint unsigned prompt_b = TokBase + 64'h1000;

      start_block(2);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();

      // miss, then FILL the blocks
      cmd_expect(0, OP_OPEN, 0, 30, 0, 0, ST_OK);
      prompt_tokens(prompt_a, 40, 5, 40, 5);
      run_prefix(0, 30, 40, prompt_a, 0, cpl);
      if (cpl.anchor != 16'hffff) fail("PREFIX with no hit: anchor is not 0xFFFF");
      for (int b = 0; b < 3; b++) check_header_tokens(30, b, prompt_a, 40);
      for (int b = 0; b < 3; b++) send_fill(0, 30, b, ModeRandom, 41, ST_OK);
      drain("fills");

      // the same prompt hits both full blocks
      cmd_expect(0, OP_OPEN, 0, 31, 0, 0, ST_OK);
      prompt_tokens(prompt_a, 40, 5, 40, 5);
      run_prefix(0, 31, 40, prompt_a, 2, cpl);
      if (cpl.anchor != 16'(dut_page(30, 1))) fail("PREFIX anchor is not the page of block 1");
      if (dut_page(31, 0) != dut_page(30, 0) || dut_page(31, 1) != dut_page(30, 1)) fail("hit blocks not shared");
      if (dut_page(31, 2) == dut_page(30, 2)) fail("partial block shared");
      preload(31, 32, 40, ModeRandom, 43);
      for (int unsigned h = 0; h < 2; h++) begin
        send_decode(0, 31, h, 0, 40, 1'b0, ModeRandom, 43);
        send_decode(0, 30, h, 0, 40, 1'b0, ModeRandom, 41);
      end
      drain("decode over shared pages");

      // a prompt that differs from block 1 on hits once
      cmd_expect(0, OP_OPEN, 0, 32, 0, 0, ST_OK);
      prompt_tokens(prompt_b, 40, 5, 16, 6);
      run_prefix(0, 32, 40, prompt_b, 1, cpl);

      // a filled tree page is never written by a packet
      send_fill(0, 31, 0, ModeRandom, 44, ST_SHARED_PAGE);
      drain("shared fill");

      cmd_expect(0, OP_FREE, 0, 30, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 31, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 32, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      check_memory();
    end
  join
endtask

task automatic test_l1();
  fork
    begin
      cpl_entry_t cpl;
      int unsigned index;
      int unsigned page;
      bit [31:0] evictable;
      int unsigned polls = 0;

      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      standard_tenant(1, 1, 1024, 8);
      apply_settings();

      cmd_expect(0, OP_OPEN, 0, 40, 0, 0, ST_OK);
      prompt_tokens(TokBase, 16, 9, 16, 9);
      run_prefix(0, 40, 16, TokBase, 0, cpl);
      send_fill(0, 40, 0, ModeRandom, 51, ST_OK);
      drain("fill");
      page = dut_page(40, 0);
      cmd_expect(0, OP_FREE, 0, 40, 0, 0, ST_OK);
      reg_expect(RegPagesEvictable, 1, "PAGES_EVICTABLE after FREE");

      // the verify read of the page is held back while the page is evicted
      u_hbm.delay_reads(HdrBase + longint'(page) * HeaderBytes, HdrBase + longint'(page + 1) * HeaderBytes, 6000);
      cmd_expect(0, OP_OPEN, 0, 41, 0, 0, ST_OK);
      prompt_tokens(TokBase, 16, 9, 16, 9);
      submit(0, make_desc(OP_PREFIX, 0, 41, 0, 16, TokBase, 99), index);
      cycles(400);
      reg_write(RegLowWatermark, NumPages);
      reg_write(RegHighWatermark, NumPages);
      fk_cfg_global(1, int'(NumPages), int'(NumPages), 16);
      cmd_expect(1, OP_OPEN, 0, 42, 0, 0, ST_OK);
      do begin
        reg_read(RegPagesEvictable, evictable);
        polls++;
      end while (evictable != 0 && polls < 400);
      if (evictable != 0) fail("the evictable page was not evicted by background eviction");
      cmd_expect(1, OP_APPEND, 0, 42, 0, 64, ST_OK);

      // the match is now stale, so the block is a miss
      wait_cpl(0, index, cpl);
      if (cpl.hits != 0) fail($sformatf("L1: %0d hits on an evicted page", cpl.hits));
      fk_tok_clear();
      prompt_tokens(TokBase, 16, 9, 16, 9);
      model_cmd(0, OP_PREFIX, 0, 41, 0, 16, TokBase, cpl);
      u_hbm.delay_reads(0, 0, 0);
      reg_write(RegLowWatermark, 64);
      reg_write(RegHighWatermark, 128);
      fk_cfg_global(1, 64, 128, 16);
      cycles(200);
      check_page_counts();
    end
  join
endtask

task automatic test_quota();
  fork
    begin
      cpl_entry_t cpl;

      start_block(1);
      configure_tenant(0, 1, 64, 32, 0, 0, 8);
      configure_tenant(1, 1, 8, 0, 0, 0, 8);
      setup_ring(0, 4, 1'b1);
      setup_ring(1, 4, 1'b1);
      apply_settings();

      // A fills a prompt that B then shares
      cmd_expect(0, OP_OPEN, 0, 50, 0, 0, ST_OK);
      prompt_tokens(TokBase, 64, 12, 64, 12);
      run_prefix(0, 50, 64, TokBase, 0, cpl);
      for (int b = 0; b < 4; b++) send_fill(0, 50, b, ModeRandom, 61, ST_OK);
      drain("fills");
      cmd_expect(1, OP_OPEN, 0, 51, 0, 0, ST_OK);
      prompt_tokens(TokBase, 64, 12, 64, 12);
      run_prefix(1, 51, 64, TokBase, 4, cpl);
      check_usage(0);
      check_usage(1);

      // A lets go; B runs into its quota
      cmd_expect(0, OP_FREE, 0, 50, 0, 0, ST_OK);
      check_usage(0);
      cmd_expect(1, OP_APPEND, 0, 51, 0, 64, ST_OK);
      cmd_expect(1, OP_APPEND, 0, 51, 0, 16, ST_QUOTA);
      check_usage(1);

      // A's allocation within its reserve succeeds
      cmd_expect(0, OP_OPEN, 0, 52, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 52, 0, 512, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 52, 0, 513, ST_QUOTA);
      check_usage(0);
      cycles(200);
      check_page_counts();
    end
  join
endtask

// keeps every listed tenant's source queue topped up with long decodes
task automatic feed(int unsigned tenant, int unsigned seq, int unsigned ctx_len, int unsigned depth,
                    int unsigned checked);
  int unsigned sent = 0;
  while (feeding) begin
    if (u_qsrc.backlog(tenant) < depth) begin
      send_decode(tenant, seq, 0, 0, ctx_len, 1'b0, ModeRandom, 71 + seq, sent < checked);
      sent++;
    end
    cycles(4);
  end
endtask

task automatic long_sequences(int unsigned tenant, int unsigned first_seq, int unsigned count, int unsigned tokens);
  for (int unsigned s = first_seq; s < first_seq + count; s++) begin
    cmd_expect(tenant, OP_OPEN, 0, s, 0, 0, ST_OK);
    cmd_expect(tenant, OP_APPEND, 0, s, 0, tokens, ST_OK);
    for (int unsigned b = 0; b < tokens / 16; b++) begin
      int unsigned page = dut_page(s, b);
      write_scales(page, 0, bf16_pattern(page, 4), bf16_pattern(page + 99991, 2));
      page_owner[int'(page)] = tenant;
    end
  end
endtask

task automatic test_perf();
  fork
    begin
      localparam int unsigned Window = 50000;
      real fraction;

      start_block(1);
      standard_tenant(0, 1, 8 * 256 + 64, JobSlots);
      apply_settings();
      u_hbm.set_ordering(1'b0, 1'b0);
      u_hbm.set_latency(1'b0, 200, 200, 200);
      u_hbm.set_backpressure(100, 100, 100);
      u_sink.set_backpressure(100);
      long_sequences(0, 60, 8, 4096);

      // eight contexts kept busy with 4,096-token decodes
      feeding = 1'b1;
      for (int unsigned s = 0; s < 8; s++) begin
        fork
          automatic int unsigned seq = 60 + s;
          feed(0, seq, 4096, 2, 32'hffff_ffff);
        join_none
      end
      cycles(8000);
      u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
      cycles(Window);
      fraction = real'(u_hbm.window_beats) / real'(NumLanes * Window);
      feeding  = 1'b0;
      $display("perf: %s kv_beat_fraction=%0.3f (make test-top-perf-%s)", BuildName, fraction, BuildName);
      if (fraction < 0.90) fail($sformatf("kv_beat_fraction %0.3f is below the target 0.90", fraction));

      // results still in flight are not waited for
      cycles(100);
      if (sb.output_checks == 0) fail("perf: no decode result was checked");
      sb.expected.delete();
      u_qsrc.flush();
    end
  join
endtask

task automatic test_fairness();
  fork
    begin
      localparam int unsigned Window = 50000;
      longint unsigned bytes[8];
      longint unsigned total = 0;
      int unsigned weight[8] = '{1, 2, 3, 4, 5, 6, 7, 8};
      int unsigned tokens = 1024;
      int unsigned depth = 3;

      // with +fair_order, weights out of ascending order, jobs of 32 blocks and four queued
      if ($test$plusargs("fair_order")) begin
        weight = '{8, 3, 4, 2, 6, 7, 5, 1};
        tokens = 512;
        depth  = 4;
      end

      start_block(1);
      fk_share_reset();
      for (int unsigned t = 0; t < 8; t++) begin
        standard_tenant(t, weight[t], 64 + 16, JobSlots / 8);
        fk_share_tenant(int'(t), int'(weight[t]), 1);
      end
      apply_settings();
      u_hbm.set_ordering(1'b0, 1'b0);
      u_hbm.set_latency(1'b0, 200, 200, 200);
      for (int unsigned t = 0; t < 8; t++) long_sequences(t, 70 + t, 1, tokens);

      feeding = 1'b1;
      for (int unsigned t = 0; t < 8; t++) begin
        fork
          automatic int unsigned tenant = t;
          feed(tenant, 70 + tenant, tokens, depth, 32'hffff_ffff);
        join_none
      end
      cycles(8000);
      u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
      cycles(Window);
      feeding = 1'b0;

      foreach (u_hbm.page_beats[page]) begin
        if (page_owner.exists(page)) bytes[page_owner[page]] += 64 * u_hbm.page_beats[page];
      end
      foreach (bytes[t]) total += bytes[t];
      if (total == 0) fail("fairness: no K/V was fetched");
      for (int t = 0; t < 8; t++) begin
        $display("fairness: %s tenant %0d weight %0d share %0.4f expected %0.4f", BuildName, t, weight[t],
                 (total == 0) ? 0.0 : real'(bytes[t]) / real'(total), fk_share_expected(t));
        if (total != 0 && !fk_share_check(t, bytes[t], total, 0.03)) begin
          fail($sformatf("fairness: tenant %0d share is not within 3%% of its weight share", t));
        end
      end
      sb.expected.delete();
      u_qsrc.flush();
    end
  join
endtask

task automatic test_reset();
  fork
    begin
      int unsigned index;

      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();
      cmd_expect(0, OP_OPEN, 0, 90, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 90, 0, 64, ST_OK);
      preload(90, 0, 64, ModeRandom, 81);
      for (int i = 0; i < 6; i++) send_decode(0, 90, 0, 0, 64 - i, 1'b0, ModeRandom, 81);
      submit(0, make_desc(OP_OPEN, 0, 91, 0, 0, 0, 5), index);
      cycles(300);

      // asynchronous reset in mid-traffic
      @(negedge clk_i);
      rst_ni = 1'b0;
      u_apb.abort();
      u_qsrc.flush();
      u_sink.flush();
      sb.expected.delete();
      cpl_store.delete();
      cycles(5);
      if (q_in_tready || att_out_tvalid || hbm_rd_arvalid != '0 || hbm_wr_awvalid || host_arvalid) begin
        fail("a port is active in reset");
      end
      @(posedge clk_i);
      release_reset_with_access();
      reg_expect(RegPagesFree, NumPages, "PAGES_FREE after reset");
      reg_expect(treg(0, TenRingStatus), 1, "RING_STATUS after reset");
      reg_expect(treg(0, TenSqHead), 0, "SQ_HEAD after reset");

      // a reset during the sweep
      cycles(20);
      rst_ni <= 1'b0;
      cycles(2);
      release_reset_with_access();

      // the block works again
      bring_up(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();
      cmd_expect(0, OP_OPEN, 0, 90, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 90, 0, 40, ST_OK);
      kv_shadow.delete();
      scale_shadow.delete();
      preload(90, 0, 40, ModeRandom, 82);
      send_decode(0, 90, 0, 0, 40, 1'b0, ModeRandom, 82);
      drain("after reset");
    end
  join
endtask

task automatic test_axierr();
  fork
    begin
      cpl_entry_t cpl;
      bit [31:0] data;
      int unsigned page;
      int unsigned index;
      fk_tb_expect e;

      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();
      reg_write(RegErrEnable, 32'h1f);

      // a K/V read error ends the decode with MEM_ERROR
      cmd_expect(0, OP_OPEN, 0, 80, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 80, 0, 32, ST_OK);
      preload(80, 0, 32, ModeRandom, 91);
      page = dut_page(80, 1);
      u_hbm.inject_read_error(kv_addr(Build, KvBase, heads, page, 0, 0, 0), kv_addr(
                              Build, KvBase, heads, page + 1, 0, 0, 0), 1);
      send_decode(0, 80, 0, 0, 32, 1'b0, ModeRandom, 91);
      e = sb.expected[int'(next_tag)-1];
      e.status = ST_MEM_ERROR;
      drain("read error");
      reg_read(RegErrStatus, data);
      if (!data[0]) fail("ERR_STATUS.MEM_READ not set");
      reg_expect(RegMemErrCount, 1, "MEM_ERR_COUNT");
      cycles(2);
      if (err_irq !== 1'b1) fail("err_irq_o low with MEM_READ set and enabled");
      reg_write(RegErrStatus, 32'h1f);
      reg_write(RegMemErrCount, 0);
      reg_expect(RegMemErrCount, 0, "MEM_ERR_COUNT after clearing");
      cycles(2);
      if (err_irq !== 1'b0) fail("err_irq_o high after ERR_STATUS was cleared");

      // the block still decodes
      send_decode(0, 80, 0, 0, 32, 1'b0, ModeRandom, 91);
      drain("after read error");

      // a write error on an appended token is counted
      cmd_expect(0, OP_APPEND, 0, 80, 0, 1, ST_OK);
      page = dut_page(80, 2);
      u_hbm.inject_write_error(kv_addr(Build, KvBase, heads, page, 0, 0, 0), kv_addr(
                               Build, KvBase, heads, page + 1, 0, 0, 0), 1);
      send_decode(0, 80, 0, 32, 33, 1'b1, ModeRandom, 91);
      e = sb.expected[int'(next_tag)-1];
      e.any_status = 1'b1;
      drain("write error");
      for (int c = 0; c < 4; c++) kv_shadow.delete(shadow_key(page, 0, 0, c));
      cycles(100);
      reg_read(RegErrStatus, data);
      if (!data[1]) fail("ERR_STATUS.MEM_WRITE not set");
      reg_expect(RegWrErrCount, 1, "WR_ERR_COUNT");
      reg_write(RegErrStatus, 32'h1f);

      // a descriptor fetch error faults the ring until RING_SIZE is written
      u_host.inject_read_error(SqBase + 64 * sq_tail[0], SqBase + 64 * sq_tail[0] + 64, 1);
      submit(0, make_desc(OP_OPEN, 0, 81, 0, 0, 0, 6), index);
      do begin
        cycles(16);
        reg_read(treg(0, TenRingStatus), data);
      end while (!data[1]);
      reg_expect(RegRingFaultCount, 1, "RING_FAULT_COUNT");
      reg_read(RegErrStatus, data);
      if (!data[2]) fail("ERR_STATUS.RING_FAULT not set");
      reg_write(treg(0, TenRingSize), 4);
      sq_tail[0]  = 0;
      cq_head[0]  = 0;
      cq_phase[0] = 1'b1;
      reg_expect(treg(0, TenRingStatus), 1, "RING_STATUS after RING_SIZE");
      cmd_expect(0, OP_OPEN, 0, 81, 0, 0, ST_OK);
      reg_write(RegErrStatus, 32'h1f);

      // a token-block read error ends the PREFIX with MEM_ERROR and no change
      prompt_tokens(TokBase, 32, 17, 32, 17);
      u_host.inject_read_error(TokBase, TokBase + 64, 1);
      submit(0, make_desc(OP_PREFIX, 0, 81, 0, 32, TokBase, 7), index);
      wait_cpl(0, index, cpl);
      if (cpl.status != ST_MEM_ERROR) fail($sformatf("PREFIX with a token read error: status 0x%02h", cpl.status));
      check_usage(0);
      reg_read(RegErrStatus, data);
      if (!data[0]) fail("ERR_STATUS.MEM_READ not set by the token read error");
      reg_write(RegErrStatus, 32'h1f);

      // a FILL whose write fails returns MEM_ERROR and leaves its node unfilled
      prompt_tokens(TokBase, 16, 18, 16, 18);
      run_prefix(0, 81, 16, TokBase, 0, cpl);
      page = dut_page(81, 0);
      reg_write(RegWrErrCount, 0);
      u_hbm.inject_write_error(kv_addr(Build, KvBase, heads, page, 0, 0, 0), kv_addr(
                               Build, KvBase, heads, page + 1, 0, 0, 0), 1);
      fill_fails = 1'b1;
      send_fill(0, 81, 0, ModeRandom, 92, ST_MEM_ERROR);
      fill_fails = 1'b0;
      drain("fill write error");
      reg_expect(RegWrErrCount, 1, "WR_ERR_COUNT after the FILL");
      cmd_expect(0, OP_OPEN, 0, 83, 0, 0, ST_OK);
      prompt_tokens(TokBase, 16, 18, 16, 18);
      run_prefix(0, 83, 16, TokBase, 0, cpl);
      reg_write(RegErrStatus, 32'h1f);

      // a completion write error faults the ring; the command itself took effect
      u_host.inject_write_error(CqBase + 16 * cq_head[0], CqBase + 16 * cq_head[0] + 16, 1);
      submit(0, make_desc(OP_OPEN, 0, 82, 0, 0, 0, 8), index);
      do begin
        cycles(16);
        reg_read(treg(0, TenRingStatus), data);
      end while (!data[1]);
      cpl = '0;
      cpl.status = ST_OK;
      cpl.anchor = 16'hffff;
      model_cmd(0, OP_OPEN, 0, 82, 0, 0, 0, cpl);
      reg_expect(RegRingFaultCount, 2, "RING_FAULT_COUNT after the completion write error");
      reg_write(treg(0, TenRingSize), 4);
      sq_tail[0]  = 0;
      cq_head[0]  = 0;
      cq_phase[0] = 1'b1;
      cmd_expect(0, OP_FREE, 0, 82, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      check_memory();
    end
  join
endtask

function automatic string block_pages(int unsigned seq);
  return $sformatf("%0d %0d %0d", dut_page(seq, 0), dut_page(seq, 1), dut_page(seq, 2));
endfunction

task automatic test_r2();
  fork
    begin
      cpl_entry_t cpl[2];
      cpl_entry_t third;
      cmd_desc_t desc[2];
      int unsigned index[2];
      int unsigned seq[2] = '{100, 101};
      longint unsigned user_tag[2];

      start_block(1);
      configure_tenant(0, 1, 1024, 0, 0, 64, 8);
      configure_tenant(1, 1, 1024, 0, 0, 64, 8);
      setup_ring(0, 4, 1'b1);
      setup_ring(1, 4, 1'b1);
      apply_settings();
      cmd_expect(0, OP_OPEN, 0, 100, 0, 0, ST_OK);
      cmd_expect(1, OP_OPEN, 0, 101, 0, 0, ST_OK);

      // both descriptors wait in the rings, then the doorbells go out back to back
      prompt_tokens(TokBase, 48, 21, 48, 21);
      for (int t = 0; t < 2; t++) begin
        user_tag[t] = 64'h0072_0000_0000_0000 + t;
        desc[t] = make_desc(OP_PREFIX, 0, seq[t], 0, 48, TokBase, user_tag[t]);
        index[t] = sq_tail[t];
        u_host.write_desc(SqBase + RingStride * t + 64 * index[t], desc[t]);
        sq_tail[t] = (sq_tail[t] + 1) % ring_entries[t];
      end
      reg_write(treg(0, TenSqTail), sq_tail[0]);
      reg_write(treg(1, TenSqTail), sq_tail[1]);
      wait_cpl(0, index[0], cpl[0]);
      wait_cpl(1, index[1], cpl[1]);
      for (int t = 0; t < 2; t++) begin
        if (cpl[t].user_tag != user_tag[t]) fail($sformatf("r2: tenant %0d user_tag not echoed", t));
        if (cpl[t].status != ST_OK) fail($sformatf("r2: tenant %0d PREFIX status 0x%02h", t, cpl[t].status));
        $display("r2: tenant %0d hits %0d anchor 0x%04h pages %s", t, cpl[t].hits, cpl[t].anchor, block_pages(seq[t]));
      end

      // the model takes the first doorbell's command first
      for (int t = 0; t < 2; t++) model_cmd(t, OP_PREFIX, 0, seq[t], 0, 48, TokBase, cpl[t]);
      cycles(200);
      check_page_counts();
      check_usage(0);
      check_usage(1);

      // every block of both sequences filled, so the inserted chain is complete
      for (int t = 0; t < 2; t++) begin
        for (int b = 0; b < 3; b++) send_fill(t, seq[t], b, ModeRandom, 121 + t, ST_OK);
      end
      drain("r2 fills");
      check_page_counts();

      // a third lookup hits the inserted chain only
      cmd_expect(1, OP_OPEN, 0, 102, 0, 0, ST_OK);
      prompt_tokens(TokBase, 48, 21, 48, 21);
      run_prefix(1, 102, 48, TokBase, 3, third);
      $display("r2: third lookup hits %0d pages %s", third.hits, block_pages(102));

      // blocks 1 and 2 behind a different block 0 are never hit
      cmd_expect(0, OP_OPEN, 0, 103, 0, 0, ST_OK);
      prompt_tokens(TokBase + 64'h1000, 48, 22, 16, 21);
      run_prefix(0, 103, 48, TokBase + 64'h1000, 0, third);
      check_usage(0);
      check_usage(1);

      // the uninserted sequence goes first so its pages return to the pool
      cmd_expect(1, OP_FREE, 0, 101, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      cmd_expect(0, OP_FREE, 0, 100, 0, 0, ST_OK);
      cmd_expect(1, OP_FREE, 0, 102, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 103, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      check_usage(0);
      check_usage(1);
      check_memory();
    end
  join
endtask

task automatic test_r5();
  fork
    begin
      int unsigned page;
      int unsigned copy;
      int unsigned status;
      bit [31:0] count;

      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();

      // slots 0 to 3 written, slot 4 holds a marker that a refused append must keep
      cmd_expect(0, OP_OPEN, 0, 110, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 110, 0, 12, ST_OK);
      preload(110, 0, 4, ModeRandom, 131);
      page = dut_page(110, 0);
      for (int c = 0; c < 4; c++) write_chunk(page, 0, 4, c, chunk_pattern(32'h5e17_0000 + c));
      cmd_expect(0, OP_OPEN, 0, 111, 0, 0, ST_OK);
      cmd_expect(0, OP_FORK, 0, 110, 111, 0, ST_OK);
      if (dut_page(111, 0) != page) fail("r5: FORK did not share the partly filled page");

      // a DECODE append into the shared page
      status = fk_pkt_decode(0, 110, 0, 4, 5, 1);
      if (status != ST_SHARED_PAGE) fail($sformatf("r5: model status 0x%02h for the shared append", status));
      send_decode(0, 110, 0, 4, 5, 1'b1, ModeRandom, 131);
      drain("shared append");
      reg_read(RegPktErrCount, count);
      $display("r5: PKT_ERR_COUNT %0d after the refused append", count);
      cycles(100);
      check_memory();

      // APPEND 0 copies the page for the sequence that appends
      cmd_expect(0, OP_APPEND, 0, 110, 0, 0, ST_OK);
      copy = dut_page(110, 0);
      if (copy == page) fail("r5: APPEND 0 left the shared page in place");
      if (dut_page(111, 0) != page) fail("r5: the fork lost its page after the copy");
      for (int t = 0; t < 5; t++) begin
        for (int c = 0; c < 4; c++) kv_shadow[shadow_key(copy, 0, t, c)] = kv_shadow[shadow_key(page, 0, t, c)];
      end
      scale_shadow[longint'(copy)*8] = scale_shadow[longint'(page)*8];
      cycles(100);
      check_memory();

      // the retried append lands in the copy, and the fork still reads the marker
      send_decode(0, 110, 0, 4, 5, 1'b1, ModeRandom, 131);
      drain("retried append");
      send_decode(0, 110, 0, 0, 5, 1'b0, ModeRandom, 131);
      send_decode(0, 111, 0, 0, 5, 1'b0, ModeRandom, 131);
      drain("decode after the copy");
      if (sb.output_checks < 3) fail($sformatf("r5: %0d outputs compared, expected 3", sb.output_checks));
      check_memory();
      check_page_counts();
      check_usage(0);

      cmd_expect(0, OP_FREE, 0, 110, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 111, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      check_usage(0);
    end
  join
endtask

task automatic test_teardown();
  fork
    begin
      localparam int unsigned Queued = 16;
      cpl_entry_t cpl;
      cmd_desc_t desc;
      int unsigned index;
      int unsigned first_tag;
      int unsigned late_tag;
      int unsigned torn;
      int unsigned polls = 0;
      bit [31:0] data;
      bit busy_seen;
      fk_tb_expect e;

      start_block(1);
      standard_tenant(0, 1, 1024, Queued);
      standard_tenant(1, 1, 1024, 4);
      apply_settings();

      // tenant 0: two sequences, one pinned; tenant 1: one sequence
      cmd_expect(0, OP_OPEN, 0, 120, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 120, 0, 256, ST_OK);
      preload(120, 0, 256, ModeRandom, 141);
      cmd_expect(0, OP_OPEN, 0, 121, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 121, 0, 40, ST_OK);
      cmd_expect(0, OP_PIN, 0, 121, 0, 32, ST_OK);
      cmd_expect(1, OP_OPEN, 0, 130, 0, 0, ST_OK);
      cmd_expect(1, OP_APPEND, 0, 130, 0, 40, ST_OK);
      preload(130, 0, 40, ModeRandom, 142);
      check_page_counts();

      // K/V reads held back so that decodes queue and teardown stays busy
      u_hbm.delay_reads(KvBase, KvBase + longint'(NumPages) * PageHeadBytes, 6000);
      first_tag = next_tag;
      for (int i = 0; i < int'(Queued); i++) begin
        send_decode(0, 120, 0, 0, 256 - i, 1'b0, ModeRandom, 141);
        e = sb.expected[int'(next_tag)-1];
        e.any_status = 1'b1;
      end
      while (u_qsrc.backlog(0) != 0) cycles(8);
      cycles(50);

      // start
      teardown_tenants[0] = 1'b1;
      fk_teardown_start(0);
      reg_write(RegTeardown, 32'h100);
      reg_read(RegStatus, data);
      busy_seen = data[2];
      reg_read(treg(0, TenRingStatus), data);
      if (!data[2]) fail("teardown: RING_STATUS.TEARDOWN low while the teardown runs");
      reg_read(RegTeardown, data);
      if (!data[8] || data[5:0] != 0) fail($sformatf("teardown: TEARDOWN reads 0x%08h during the teardown", data));
      if (q_credit[0] !== 1'b0) fail("teardown: q_credit_o[0] high during the teardown");
      reg_expect_error(1'b1, RegTeardown, 32'h101, 4'hf, "second teardown while BUSY");

      // a new command and a new packet of the tenant
      desc = make_desc(OP_OPEN, 0, 122, 0, 0, 0, 64'h7d);
      submit(0, desc, index);
      late_tag = next_tag;
      send_decode(0, 120, 0, 0, 16, 1'b0, ModeRandom, 141);
      u_qsrc.pending[u_qsrc.pending.size()-1].needs_credit = 1'b0;
      if (sb.expected[int'(late_tag)].status != ST_TORN_DOWN) fail("teardown: model does not refuse the late packet");
      wait_cpl(0, index, cpl);
      reg_read(RegStatus, data);
      if (!data[2]) fail("teardown: STATUS.TEARDOWN_BUSY low before the held K/V reads returned");
      model_cmd(0, OP_OPEN, 0, 122, 0, 0, 0, cpl);
      if (cpl.status != ST_TORN_DOWN) fail($sformatf("teardown: new OPEN status 0x%02h", cpl.status));

      // the other tenant's commands run meanwhile
      cmd_expect(1, OP_APPEND, 0, 130, 0, 8, ST_OK);

      // end
      u_hbm.delay_reads(0, 0, 0);
      do begin
        cycles(32);
        reg_read(RegStatus, data);
        busy_seen |= data[2];
        polls++;
      end while (data[2] && polls < 2000);
      if (data[2]) fail("teardown: STATUS.TEARDOWN_BUSY did not fall");
      if (!busy_seen) fail("teardown: STATUS.TEARDOWN_BUSY never read 1");
      void'(fk_teardown(0));
      teardown_tenants[0] = 1'b0;
      reg_expect(RegTeardown, 0, "TEARDOWN after the end");
      reg_read(RegErrStatus, data);
      if (!data[4]) fail("teardown: ERR_STATUS.TEARDOWN_DONE not set");
      reg_write(RegErrStatus, 32'h10);
      reg_expect(treg(0, TenRingStatus), 1, "RING_STATUS of tenant 0 after the teardown");
      reg_expect(treg(0, TenUsage), 0, "USAGE of tenant 0 after the teardown");
      reg_expect(treg(0, TenPinned), 0, "PINNED of tenant 0 after the teardown");
      drain("teardown");
      torn = sb.status_count.exists(int'(ST_TORN_DOWN)) ? sb.status_count[int'(ST_TORN_DOWN)] : 0;
      $display("teardown: %0d of %0d queued decodes and the late packet returned TORN_DOWN, %0d outputs compared",
               (torn == 0) ? 0 : torn - 1, Queued, sb.output_checks);
      if (torn < 2) fail("teardown: no queued decode returned TORN_DOWN");
      cycles(200);
      check_page_counts();
      check_usage(0);
      check_usage(1);

      // the other tenant decodes, and the torn-down tenant can start again
      send_decode(1, 130, 0, 0, 40, 1'b0, ModeRandom, 142);
      drain("tenant 1 after the teardown");
      cmd_expect(0, OP_OPEN, 0, 120, 0, 0, ST_OK);
      cmd_expect(0, OP_APPEND, 0, 120, 0, 16, ST_OK);
      cmd_expect(1, OP_FREE, 0, 130, 0, 0, ST_OK);
      cmd_expect(0, OP_FREE, 0, 120, 0, 0, ST_OK);
      cycles(200);
      check_page_counts();
      check_usage(0);
      check_usage(1);
    end
  join
endtask
