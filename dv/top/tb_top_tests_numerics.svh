// outputs at the bottom of BF16's range, and shares of weights in other tenant orders

// BF16 code of +2^e, normal or subnormal
function automatic int unsigned bf16_power_of_two(int e);
  if (e >= -126) return (e + 127) << 7;
  return 1 << (e + 133);
endfunction

// token of one V code in every dimension; K is zero or a finite pattern
function automatic void write_flat_token(int unsigned seq, int unsigned token, bit zero_k, bit [7:0] v_code,
                                         int unsigned seed);
  int unsigned page = dut_page(seq, token / 16);
  for (int unsigned c = 0; c < 4; c++) begin
    beat_t data = chunk_pattern(seed * 16411 + token * 4 + c);
    for (int i = 0; i < 32; i++) begin
      if (zero_k) data[8*i+:8] = 8'h00;
      data[8*(32+i)+:8] = v_code;
    end
    write_chunk(page, 0, token % 16, c, data);
  end
endfunction

// the model's BF16 result of element 0 for an expectation
function automatic int model_code(fk_tb_expect e);
  fk_att_begin(int'(e.ctx_len));
  for (int b = 0; b < 32; b++) fk_att_set_q_beat(b, e.q[b]);
  for (int t = 0; t < int'(e.ctx_len); t++) begin
    for (int c = 0; c < 4; c++) fk_att_set_chunk(t, c, e.chunk[t*4+c]);
  end
  for (int blk = 0; blk < (int'(e.ctx_len) + 15) / 16; blk++) begin
    fk_att_set_block_scales(blk, int'(e.k_scale[blk]), int'(e.v_scale[blk]));
  end
  fk_att_run();
  return fk_att_out_bf16(0, 0);
endfunction

// One DECODE over a new sequence whose tokens hold V code v_first (token 0) or v_rest in every
// dimension, with K scale 1.0 and the same V scale on every page. The model's BF16 result must be
// want, and with exact set the engine's output must be want bit for bit as well; otherwise the
// engine is held to the bound against the model's float64 result.
task automatic flat_case(int unsigned seq, int unsigned ctx_len, bit [15:0] v_scale, bit zero_k, bit [7:0] v_first,
                         bit [7:0] v_rest, int unsigned want, bit exact, string what);
  fk_tb_expect e;
  int code;
  cmd_expect(0, OP_OPEN, 0, seq, 0, 0, ST_OK);
  cmd_expect(0, OP_APPEND, 0, seq, 0, ctx_len, ST_OK);
  for (int unsigned b = 0; b < (ctx_len + 15) / 16; b++) write_scales(dut_page(seq, b), 0, 16'h3f80, v_scale);
  for (int unsigned t = 0; t < ctx_len; t++) write_flat_token(seq, t, zero_k, (t == 0) ? v_first : v_rest, seq);
  send_decode(0, seq, 0, 0, ctx_len, 1'b0, ModeRandom, seq);
  e = sb.expected[int'((next_tag+65535)%65536)];
  if (exact) e.exact_code = int'(want);
  e.show_first = 1'b1;
  code = model_code(e);
  $display("subnormal: %s, seq %0d, V scale 0x%04h, expected 0x%04h (%s), model 0x%04h", what, seq, v_scale, want,
           exact ? "exact" : "within the bound", code);
  if (code != int'(want)) fail($sformatf("subnormal: %s: model gives 0x%04h, expected 0x%04h", what, code, want));
endtask

task automatic test_subnormal();
  fork
    begin
      int unsigned seq = 20;

      start_block(1);
      standard_tenant(0, 1, 1024, 8);
      apply_settings();

      // one token of V 1.0 under the V scale 2^e, exact in every element
      for (int e = -124; e >= -133; e--) begin
        flat_case(seq, 1, 16'(bf16_power_of_two(e)), 1'b0, 8'h38, 8'h38, bf16_power_of_two(e), 1'b1, $sformatf(
                  "2^%0d", e));
        seq++;
      end
      flat_case(seq, 1, 16'(bf16_power_of_two(-130)), 1'b0, 8'hb8, 8'hb8, 16'h8008, 1'b1, "-2^-130");
      seq++;

      // equal scores, so the result is the mean of V under the scale
      flat_case(seq, 16, 16'h0040, 1'b1, 8'h3f, 8'h40, 16'h0080, 1'b0, "127.5 x 2^-133, a tie up to 2^-126");
      seq++;
      flat_case(seq, 32, 16'h0040, 1'b1, 8'h3f, 8'h40, 16'h0080, 1'b0, "127.75 x 2^-133, up to 2^-126");
      seq++;
      flat_case(seq, 32, 16'h0080, 1'b1, 8'h36, 8'h38, 16'h0080, 1'b0, "127.5 x 2^-133 under a normal scale");
      seq++;
      flat_case(seq, 3, 16'h0001, 1'b1, 8'h69, 8'h68, 16'h0043, 1'b0, "200 / 3 x 2^-133");
      seq++;
      flat_case(seq, 2, 16'h0001, 1'b1, 8'h38, 8'h40, 16'h0002, 1'b0, "1.5 x 2^-133, a tie to even");
      seq++;
      drain("subnormal");
    end
  join
endtask

// Tenant jobs and K/V beats requested, from the ports. A tenant is taken as backlogged while the
// K/V beats requested for its pages are fewer than those of the DECODE packets it has sent in full.
longint unsigned share_jobs[8];
longint unsigned share_requested[8];
longint unsigned share_job_beats;
longint unsigned share_lapses[8];
int unsigned share_all_run;
bit share_window;
bit [7:0] share_hdr_tenant;
bit share_hdr_decode;

function automatic bit share_backlogged(int unsigned tenant);
  return share_requested[tenant] < share_jobs[tenant] * share_job_beats;
endfunction

always @(posedge clk_i) begin
  bit all_backlogged;
  if (rst_ni && q_in_tvalid && q_in_tready) begin
    if (!in_packet) begin
      share_hdr_tenant = q_in_tdata[23:16];
      share_hdr_decode = q_in_tdata[7:0] == 8'(PKT_DECODE);
    end
    if (q_in_tlast && share_hdr_decode && share_hdr_tenant < 8) share_jobs[share_hdr_tenant]++;
  end
  for (int lane = 0; lane < int'(NumLanes); lane++) begin
    if (rst_ni && hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && hbm_rd_araddr[lane] >= HbmAddrW'(KvBase)) begin
      automatic longint unsigned page = (longint'(hbm_rd_araddr[lane]) - KvBase) / (longint'(PageHeadBytes) * heads);
      if (page_owner.exists(int'(page)) && page_owner[int'(page)] < 8) begin
        share_requested[page_owner[int'(page)]] += longint'(hbm_rd_arlen[lane]) + 1;
      end
    end
  end
  all_backlogged = 1'b1;
  for (int t = 0; t < 8; t++) begin
    if (!share_backlogged(t)) begin
      all_backlogged = 1'b0;
      if (share_window) share_lapses[t]++;
    end
  end
  share_all_run = all_backlogged ? share_all_run + 1 : 0;
end

// keeps depth DECODEs of a tenant outstanding, sending one as each result arrives
task automatic keep_jobs(int unsigned tenant, int unsigned seq, int unsigned ctx_len, int unsigned depth);
  while (feeding) begin
    int unsigned outstanding = 0;
    foreach (sb.expected[tag]) begin
      if (sb.expected[tag].tenant == tenant) outstanding++;
    end
    if (outstanding < depth) send_decode(tenant, seq, 0, 0, ctx_len, 1'b0, ModeRandom, 71 + seq);
    else cycles(1);
  end
endtask

// Eight backlogged tenants with the weights in the named order. Fetched K/V bytes are counted by
// owner over the window, which starts once all eight have been backlogged for Settle cycles.
task automatic test_fair_order(string name);
  fork
    begin
      localparam int unsigned Window = 50000;
      localparam int unsigned Settle = 400;
      localparam int unsigned Tokens = 512;
      int unsigned weights[8];
      int unsigned job_limit = (Build == BUILD_LARGE) ? 4 : JobSlots / 8;
      longint unsigned bytes[8];
      longint unsigned total = 0;
      int unsigned waited = 0;
      int unsigned windows = 1;
      real share;

      case (name)
        "fairmixed": weights = '{8, 3, 4, 2, 6, 7, 5, 1};
        "fairdesc": weights = '{8, 7, 6, 5, 4, 3, 2, 1};
        default: weights = '{1, 8, 2, 7, 3, 6, 4, 5};
      endcase

      start_block(1);
      fk_share_reset();
      for (int unsigned t = 0; t < 8; t++) begin
        standard_tenant(t, weights[t], 64 + 16, job_limit);
        fk_share_tenant(int'(t), int'(weights[t]), 1);
      end
      apply_settings();
      u_hbm.set_ordering(1'b0, 1'b0);
      u_hbm.set_latency(1'b0, 200, 200, 200);
      for (int unsigned t = 0; t < 8; t++) long_sequences(t, 70 + t, 1, Tokens);

      share_job_beats = Tokens * 4;
      feeding = 1'b1;
      for (int unsigned t = 0; t < 8; t++) begin
        fork
          automatic int unsigned tenant = t;
          keep_jobs(tenant, 70 + tenant, Tokens, job_limit);
        join_none
      end

      while (share_all_run < Settle && waited < 40000) begin
        cycles(1);
        waited++;
      end
      if (share_all_run < Settle) fail($sformatf("%s: the eight tenants were never backlogged together for %0d cycles",
                                                 name, Settle));
      // consecutive windows, one unless +share_windows=N asks for more
      void'($value$plusargs("share_windows=%d", windows));
      for (int w = 0; w < int'(windows); w++) begin
        u_hbm.clear_stats(KvBase, KvBase + longint'(NumPages) * PageHeadBytes);
        share_lapses = '{default: 0};
        share_window = 1'b1;
        cycles(Window);
        share_window = 1'b0;
        bytes = '{default: 0};
        total = 0;
        foreach (u_hbm.page_beats[page]) begin
          if (page_owner.exists(page)) bytes[page_owner[page]] += 64 * u_hbm.page_beats[page];
        end
        foreach (bytes[t]) total += bytes[t];
        if (total == 0) fail($sformatf("%s: no K/V was fetched", name));
        for (int t = 0; t < 8; t++) begin
          share = (total == 0) ? 0.0 : real'(bytes[t]) / real'(total);
          $display("%s: %s window %0d tenant %0d weight %0d share %0.4f expected %0.4f (%0.1f%%)", name, BuildName, w, t,
                   weights[t], share, fk_share_expected(t), 100.0 * (share / fk_share_expected(t) - 1.0));
          if (share_lapses[t] != 0) begin
            fail($sformatf("%s: tenant %0d was not backlogged in %0d cycles of the window", name, t, share_lapses[t]));
          end
          if (total != 0 && !fk_share_check(t, bytes[t], total, 0.03)) begin
            fail($sformatf("%s: window %0d: tenant %0d share is not within 3%% of its weight share", name, w, t));
          end
        end
      end
      feeding = 1'b0;

      // results still in flight are not waited for
      cycles(100);
      if (sb.output_checks == 0) fail($sformatf("%s: no decode result was checked", name));
      sb.expected.delete();
      u_qsrc.flush();
    end
  join
endtask
