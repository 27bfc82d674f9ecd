package fk_tb_pkg;
  import fk_pkg::*;

  typedef bit [511:0] beat_t;
  typedef bit [127:0] host_beat_t;

  // failures of the protocol checks, added to the test's result
  int unsigned check_errors;

  function automatic void check_failed();
    check_errors++;
  endfunction

  localparam int unsigned AxiOkay = 0;
  localparam int unsigned AxiSlverr = 2;

  // reference model
  import "DPI-C" function int fk_model_init(input int build);
  import "DPI-C" function void fk_cfg_global(
    input int heads,
    input int low_watermark,
    input int high_watermark,
    input int lookup_reserve
  );
  import "DPI-C" function void fk_cfg_domain_split(input int split);
  import "DPI-C" function void fk_cfg_tenant(
    input int tenant,
    input int weight,
    input int quota,
    input int reserve,
    input int domain,
    input int pin_budget
  );
  import "DPI-C" function int fk_cmd(
    input int tenant,
    input int opcode,
    input int flags,
    input int seq,
    input int seq_dst,
    input longint count
  );
  import "DPI-C" function int fk_cpl_hits();
  import "DPI-C" function int fk_cpl_anchor();
  import "DPI-C" function int fk_cmd_check(
    input int status,
    input int hits,
    input int dut_anchor
  );
  import "DPI-C" function void fk_cmd_set_address(input longint address);
  import "DPI-C" function int fk_hint_page(
    input int seq,
    input int block,
    input int dut_page
  );
  import "DPI-C" function void fk_hint_clear();
  import "DPI-C" function void fk_teardown_start(input int tenant);
  import "DPI-C" function int fk_teardown(input int tenant);
  import "DPI-C" function void fk_tok_clear();
  import "DPI-C" function void fk_tok_set(
    input int index,
    input int token_id
  );
  import "DPI-C" function int fk_pkt_decode(
    input int tenant,
    input int seq,
    input int head,
    input int position,
    input int ctx_len,
    input int append
  );
  import "DPI-C" function int fk_pkt_fill(
    input int tenant,
    input int seq,
    input int block
  );
  import "DPI-C" function int fk_pages(input int state);
  import "DPI-C" function int fk_tenant_usage(input int tenant);
  import "DPI-C" function int fk_tenant_pinned(input int tenant);
  import "DPI-C" function int fk_seq_spec_len(input int seq);
  import "DPI-C" function int fk_seq_page(
    input int seq,
    input int block
  );
  import "DPI-C" function int fk_bind(
    input int seq,
    input int block,
    input int dut_page
  );
  import "DPI-C" function int fk_check_invariants();
  import "DPI-C" function int fk_model_errors();
  import "DPI-C" function string fk_last_error();
  import "DPI-C" function int fk_bf16_from_double(input real value);
  import "DPI-C" function real fk_bf16_to_double(input int code);
  import "DPI-C" function int fk_fp8_from_double_sat(input real value);
  import "DPI-C" function real fk_fp8_to_double(input int code);
  import "DPI-C" function void fk_att_begin(input int ctx_len);
  import "DPI-C" function void fk_att_set_q_beat(
    input int beat,
    input bit [511:0] data
  );
  import "DPI-C" function void fk_att_set_chunk(
    input int token,
    input int chunk,
    input bit [511:0] data
  );
  import "DPI-C" function void fk_att_set_block_scales(
    input int block,
    input int k_scale_bf16,
    input int v_scale_bf16
  );
  import "DPI-C" function void fk_att_run();
  import "DPI-C" function int fk_att_out_bf16(
    input int q_head,
    input int dim
  );
  import "DPI-C" function int fk_att_check(
    input int q_head,
    input int dim,
    input int got_bf16
  );
  import "DPI-C" function real fk_att_bound(
    input int q_head,
    input int dim
  );
  import "DPI-C" function int fk_att_check_beat(
    input int beat,
    input bit [511:0] data
  );
  import "DPI-C" function void fk_share_reset();
  import "DPI-C" function void fk_share_tenant(
    input int tenant,
    input int weight,
    input int backlogged
  );
  import "DPI-C" function real fk_share_expected(input int tenant);
  import "DPI-C" function int fk_share_check(
    input int tenant,
    input longint bytes,
    input longint total_bytes,
    input real tolerance
  );

  import "DPI-C" function void fk_fetch_reset();
  import "DPI-C" function void fk_batch_begin();
  import "DPI-C" function int fk_batch_member(
    input int seq,
    input int ctx_len
  );
  import "DPI-C" function void fk_batch_end();
  import "DPI-C" function int fk_fetch_count(input int dut_page);
  import "DPI-C" function longint fk_fetch_groups(input int tenant);
  import "DPI-C" function int fk_seq_anchor_depth(input int seq);
  import "DPI-C" function void fk_free_read_error();
  import "DPI-C" function void fk_prefix_key_held(input int block);
  import "DPI-C" function void fk_charge_hold(input int tenant, input int pages);
  import "DPI-C" function int fk_lru_len();
  import "DPI-C" function int fk_lru_at(input int index);

  // byte offset of chunk c of token t in a page-head block
  function automatic int unsigned kv_offset(build_e build, int unsigned token, int unsigned chunk);
    /*verilator no_inline_task*/
    int unsigned lanes = num_lanes(build);
    return (chunk % lanes) * (PageHeadBytes / lanes) + ((token * ChunksPerToken) / lanes + chunk / lanes) * 64;
  endfunction

  function automatic longint unsigned kv_addr(build_e build, longint unsigned kv_base, int unsigned heads,
                                              int unsigned page, int unsigned head, int unsigned token,
                                              int unsigned chunk);
    /*verilator no_inline_task*/
    return kv_base + (longint'(page) * heads + head) * PageHeadBytes + kv_offset(build, token, chunk);
  endfunction

  // deterministic stimulus values
  function automatic int unsigned mix32(int unsigned x);
    /*verilator no_inline_task*/
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // finite fp8 code of moderate size
  function automatic bit [7:0] fp8_pattern(int unsigned seed);
    /*verilator no_inline_task*/
    int unsigned h = mix32(seed);
    bit [7:0] code;
    code = 8'(h % 8'h5f);
    code[7] = h[20];
    return code;
  endfunction

  function automatic bit [15:0] bf16_pattern(int unsigned seed, int range_exp);
    /*verilator no_inline_task*/
    int unsigned h = mix32(seed);
    bit [15:0] code;
    code[15]   = h[31];
    code[14:7] = 8'(127 - range_exp + int'(h[10:8]));
    code[6:0]  = h[6:0];
    return code;
  endfunction

  // a K/V chunk filled from a seed
  function automatic beat_t chunk_pattern(int unsigned seed);
    /*verilator no_inline_task*/
    beat_t chunk;
    for (int i = 0; i < 64; i++) begin
      chunk[8*i+:8] = fp8_pattern(seed * 67 + i);
    end
    return chunk;
  endfunction

  // 32 beats of Q from a seed
  function automatic beat_t q_pattern(int unsigned seed, int unsigned beat);
    /*verilator no_inline_task*/
    beat_t q;
    for (int e = 0; e < 32; e++) begin
      q[16*e+:16] = bf16_pattern(seed * 4099 + beat * 32 + e, 1);
    end
    return q;
  endfunction

  // packet headers
  function automatic beat_t decode_header(int unsigned tenant, int unsigned seq, int unsigned head,
                                          int unsigned position, int unsigned ctx_len, int unsigned tag, bit append,
                                          bit [15:0] k_scale, bit [15:0] v_scale);
    /*verilator no_inline_task*/
    q_hdr_t h;
    h = '0;
    h.pkt_type = PKT_DECODE;
    h.flags[HdrFlagAppend] = append;
    h.tenant = 8'(tenant);
    h.head = 8'(head);
    h.seq = 16'(seq);
    h.position = 16'(position);
    h.ctx_len = 16'(ctx_len);
    h.tag = 16'(tag);
    h.k_scale = k_scale;
    h.v_scale = v_scale;
    return beat_t'(h);
  endfunction

  function automatic beat_t fill_header(int unsigned tenant, int unsigned seq, int unsigned block, int unsigned tag);
    /*verilator no_inline_task*/
    q_hdr_t h;
    h = '0;
    h.pkt_type = PKT_FILL;
    h.tenant = 8'(tenant);
    h.seq = 16'(seq);
    h.block = 16'(block);
    h.tag = 16'(tag);
    return beat_t'(h);
  endfunction

  function automatic cmd_desc_t make_desc(int unsigned opcode, int unsigned flags, int unsigned seq,
                                          int unsigned seq_dst, int unsigned count, longint unsigned address,
                                          longint unsigned user_tag);
    /*verilator no_inline_task*/
    cmd_desc_t d;
    d = '0;
    d.opcode = opcode_e'(opcode);
    d.flags = 8'(flags);
    d.seq = 16'(seq);
    d.seq_dst = 16'(seq_dst);
    d.count = count;
    d.address = address;
    d.user_tag = user_tag;
    return d;
  endfunction

  // one packet on q_in
  class fk_tb_packet;
    int unsigned tenant;
    int unsigned tag;
    bit needs_credit = 1'b1;
    int unsigned gap_percent;
    beat_t beats[$];
  endclass

  // one packet seen on att_out
  class fk_tb_result;
    beat_t beats[$];
    longint unsigned cycle;

    function res_hdr_t header();
      return res_hdr_t'(beats[0][$bits(res_hdr_t)-1:0]);
    endfunction
  endclass

  // what a packet must return
  class fk_tb_expect;
    int unsigned pkt_type;
    int unsigned status;
    int unsigned tenant;
    int unsigned seq;
    int unsigned head;
    int unsigned position;
    int unsigned ctx_len;
    int unsigned block;
    int unsigned tag;
    bit check_output = 1'b1;
    bit any_status;
    // BF16 code that every output element must equal, where the result is exact; -1 when unused
    int exact_code = -1;
    bit show_first;
    beat_t q[32];
    beat_t chunk[int];
    int unsigned k_scale[int];
    int unsigned v_scale[int];
  endclass

  // results against expectations, matched by tag
  class fk_tb_scoreboard;
    fk_tb_expect expected[int];
    int unsigned errors;
    int unsigned matched;
    int unsigned output_checks;
    int unsigned status_count[int];
    bit verbose;

    function void add(fk_tb_expect e);
      if (expected.exists(int'(e.tag))) begin
        $error("scoreboard: tag %0d is already outstanding", e.tag);
        errors++;
      end
      expected[int'(e.tag)] = e;
    endfunction

    function int unsigned pending();
      return expected.num();
    endfunction

    function void fail(string text);
      $error("scoreboard: %s", text);
      errors++;
    endfunction

    function void check(fk_tb_result r);
      res_hdr_t h;
      fk_tb_expect e;
      int unsigned want_beats;
      int failures;
      int shown;
      int got;

      h = r.header();
      if (!expected.exists(int'(h.tag))) begin
        fail($sformatf("result with unknown tag %0d (type %0d status %0d)", h.tag, h.pkt_type, h.status));
        return;
      end
      e = expected[int'(h.tag)];
      expected.delete(int'(h.tag));
      matched++;
      if (status_count.exists(int'(h.status))) status_count[int'(h.status)]++;
      else status_count[int'(h.status)] = 1;

      // every header field is echoed whole, whether the packet type uses it or not
      if (h.pkt_type != 8'(e.pkt_type) || h.tenant != 8'(e.tenant) || h.head != 8'(e.head) || h.seq != 16'(e.seq) ||
          h.position != 16'(e.position) || h.ctx_len != 16'(e.ctx_len) || h.block != 16'(e.block)) begin
        fail($sformatf(
             "tag %0d: echo type/tenant/head/seq/position/ctx_len/block %02h/%02h/%02h/%04h/%04h/%04h/%04h, expected %02h/%02h/%02h/%04h/%04h/%04h/%04h",
             e.tag,
             h.pkt_type,
             h.tenant,
             h.head,
             h.seq,
             h.position,
             h.ctx_len,
             h.block,
             8'(e.pkt_type),
             8'(e.tenant),
             8'(e.head),
             16'(e.seq),
             16'(e.position),
             16'(e.ctx_len),
             16'(e.block)
             ));
      end
      if (h.reserved != '0) begin
        fail($sformatf("tag %0d: reserved header bytes are not zero", e.tag));
      end

      if (!e.any_status && h.status != 8'(e.status)) begin
        fail($sformatf("tag %0d: status 0x%02h, expected 0x%02h", e.tag, h.status, e.status));
      end
      want_beats = (h.pkt_type == PKT_DECODE && h.status == ST_OK) ? 33 : 1;
      if (r.beats.size() != want_beats) begin
        fail($sformatf("tag %0d: %0d beats, expected %0d", e.tag, r.beats.size(), want_beats));
        return;
      end
      if (want_beats != 33 || !e.check_output || h.status != 8'(e.status)) begin
        return;
      end

      // attention output against the float64 reference
      fk_att_begin(int'(e.ctx_len));
      for (int b = 0; b < 32; b++) begin
        fk_att_set_q_beat(b, e.q[b]);
      end
      for (int t = 0; t < int'(e.ctx_len); t++) begin
        for (int c = 0; c < 4; c++) begin
          if (!e.chunk.exists(t * 4 + c)) begin
            fail($sformatf("tag %0d: testbench has no K/V for token %0d", e.tag, t));
            return;
          end
          fk_att_set_chunk(t, c, e.chunk[t*4+c]);
        end
      end
      for (int blk = 0; blk < (int'(e.ctx_len) + 15) / 16; blk++) begin
        fk_att_set_block_scales(blk, int'(e.k_scale[blk]), int'(e.v_scale[blk]));
      end
      fk_att_run();
      failures = 0;
      for (int b = 0; b < 32; b++) begin
        failures += fk_att_check_beat(b, r.beats[b+1]);
      end
      output_checks++;
      if (failures != 0) begin
        fail($sformatf(
             "tag %0d: %0d of 1024 output elements outside the bound (seq %0d ctx_len %0d)",
             e.tag,
             failures,
             e.seq,
             e.ctx_len
             ));
        shown = 0;
        for (int el = 0; el < 1024 && shown < 4; el++) begin
          got = int'(r.beats[1+el/32][16*(el%32)+:16]);
          if (fk_att_check(el / 128, el % 128, got) == 0) begin
            $display("  element %0d: got 0x%04h, reference 0x%04h, bound %g", el, got, fk_att_out_bf16(
                     el / 128, el % 128), fk_att_bound(el / 128, el % 128));
            shown++;
          end
        end
      end

      if (e.show_first) begin
        $display("scoreboard: tag %0d seq %0d: element 0 is 0x%04h, reference 0x%04h", e.tag, e.seq, r.beats[1][15:0],
                 fk_att_out_bf16(0, 0));
      end

      // exact results, bit for bit
      if (e.exact_code >= 0) begin
        if (fk_att_out_bf16(0, 0) != e.exact_code) begin
          fail($sformatf("tag %0d: model gives 0x%04h where the exact result is 0x%04h", e.tag, fk_att_out_bf16(0, 0),
                         e.exact_code));
        end
        failures = 0;
        shown = 0;
        for (int el = 0; el < 1024; el++) begin
          got = int'(r.beats[1+el/32][16*(el%32)+:16]);
          if (got != e.exact_code) begin
            if (shown < 4) $display("  element %0d: got 0x%04h, exact 0x%04h", el, got, e.exact_code);
            shown++;
            failures++;
          end
        end
        if (failures != 0) begin
          fail($sformatf("tag %0d: %0d of 1024 output elements differ from the exact result 0x%04h (seq %0d)", e.tag,
                         failures, e.exact_code, e.seq));
        end
      end
    endfunction
  endclass

  // one read burst held by a subordinate model
  class fk_tb_rd_burst;
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    int unsigned resp;
    longint unsigned seq_number;
  endclass

  // read-data ordering of a subordinate: in order per ID, free across IDs
  class fk_tb_rd_sched;
    fk_tb_rd_burst bursts[$];
    fk_tb_rd_burst current;
    longint unsigned next_seq;
    bit reorder;
    bit interleave;
    bit single_first;

    function void clear();
      bursts.delete();
      current = null;
    endfunction

    function void push(int unsigned id, longint unsigned addr, int unsigned len, longint unsigned due,
                       int unsigned resp);
      fk_tb_rd_burst b = new;
      b.id = id;
      b.addr = addr;
      b.len = len;
      b.beat = 0;
      b.due = due;
      b.resp = resp;
      b.seq_number = next_seq++;
      bursts.push_back(b);
    endfunction

    function bit eligible(int index, longint unsigned now);
      if (bursts[index].due > now) return 1'b0;
      for (int i = 0; i < index; i++) begin
        if (bursts[i].id == bursts[index].id) return 1'b0;
      end
      return 1'b1;
    endfunction

    // burst of the next beat, or null when none is due
    function fk_tb_rd_burst pick(longint unsigned now);
      int candidates[$];
      if (single_first) begin
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].len == 0 && eligible(i, now)) return bursts[i];
        end
      end
      if (current != null && !interleave) return current;
      for (int i = 0; i < bursts.size(); i++) begin
        if (eligible(i, now)) begin
          candidates.push_back(i);
          if (!reorder) break;
        end
      end
      if (candidates.size() == 0) return null;
      if (current != null && $urandom_range(0, 1) == 0) return current;
      current = bursts[candidates[$urandom_range(0, candidates.size()-1)]];
      return current;
    endfunction

    // the beat of b has been accepted
    function void advance(fk_tb_rd_burst b);
      b.beat++;
      if (b.beat > b.len) begin
        foreach (bursts[i]) begin
          if (bursts[i] == b) begin
            bursts.delete(i);
            break;
          end
        end
        if (current == b) current = null;
      end
    endfunction
  endclass

  class fk_tb_wr_burst;
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    longint unsigned due;
    int unsigned resp;
    longint unsigned answered;
  endclass

endpackage
