module tb;

  import "DPI-C" function int fk_model_init(input int build);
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
  import "DPI-C" function void fk_tok_set(
    input int index,
    input int token_id
  );
  import "DPI-C" function longint fk_tok_fingerprint(input int block);
  import "DPI-C" function int fk_cpl_hits();
  import "DPI-C" function int fk_pkt_fill(
    input int tenant,
    input int seq,
    input int block
  );
  import "DPI-C" function int fk_pages(input int state);
  import "DPI-C" function int fk_check_invariants();
  import "DPI-C" function real fk_fp8_to_double(input int code);
  import "DPI-C" function int fk_bf16_from_double(input real value);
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
  import "DPI-C" function int fk_att_check_beat(
    input int beat,
    input bit [511:0] data
  );

  localparam int OpOpen = 1;
  localparam int OpPrefix = 2;
  localparam int OpFree = 6;

  bit [511:0] beat;
  int errors;

  task automatic expect_equal(input string what, input int got, input int want);
    if (got != want) begin
      $error("%s: %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  initial begin
    errors = 0;

    // formats and fingerprint
    expect_equal("fp8 0x7e", int'(fk_fp8_to_double('h7e)), 448);
    expect_equal("bf16 of 1.5", fk_bf16_from_double(1.5), 'h3fc0);
    for (int i = 0; i < 16; i++) begin
      fk_tok_set(i, i);
    end
    if (fk_tok_fingerprint(0) != 64'hCF331AD13929DFF8) begin
      $error("fingerprint: %h", fk_tok_fingerprint(0));
      errors++;
    end

    // a prompt misses, fills, then hits
    void'(fk_model_init(1));
    fk_cfg_tenant(0, 1, 1000, 0, 0, 0);
    expect_equal("open", fk_cmd(0, OpOpen, 0, 0, 0, 0), 0);
    expect_equal("prefix", fk_cmd(0, OpPrefix, 0, 0, 0, 16), 0);
    expect_equal("fill", fk_pkt_fill(0, 0, 0), 0);
    expect_equal("open", fk_cmd(0, OpOpen, 0, 1, 0, 0), 0);
    expect_equal("prefix", fk_cmd(0, OpPrefix, 0, 1, 0, 16), 0);
    expect_equal("hits", fk_cpl_hits(), 1);
    expect_equal("free", fk_cmd(0, OpFree, 0, 0, 0, 0), 0);
    expect_equal("free", fk_cmd(0, OpFree, 0, 1, 0, 0), 0);
    expect_equal("evictable", fk_pages(2), 1);
    expect_equal("invariants", fk_check_invariants(), 0);

    // one token: q = 1.0 everywhere, K = 0, V dimension d = 0.5, V scale 2.0
    fk_att_begin(1);
    for (int b = 0; b < 32; b++) begin
      for (int e = 0; e < 32; e++) begin
        beat[16*e+:16] = 16'h3f80;
      end
      fk_att_set_q_beat(b, beat);
    end
    for (int c = 0; c < 4; c++) begin
      beat = '0;
      for (int i = 0; i < 32; i++) begin
        beat[8*(32+i)+:8] = 8'h30;
      end
      fk_att_set_chunk(0, c, beat);
    end
    fk_att_set_block_scales(0, 'h3f80, 'h4000);
    fk_att_run();
    expect_equal("output", fk_att_out_bf16(3, 77), 'h3f80);
    for (int e = 0; e < 32; e++) begin
      beat[16*e+:16] = 16'h3f80;
    end
    expect_equal("check beat", fk_att_check_beat(5, beat), 0);
    beat[15:0] = 16'h4000;
    expect_equal("check beat", fk_att_check_beat(5, beat), 1);

    if (errors == 0) begin
      $display("tb_model_dpi: passed");
    end
    $finish;
  end

endmodule
