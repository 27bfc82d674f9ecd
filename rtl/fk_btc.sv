`include "fk_assert.svh"

module fk_btc
  import fk_pkg::*;
#(
    // the cache is the same in both builds
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e Build = BUILD_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned WriteCountW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // only the block-table base is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // prefetch hints for admitted contexts
    input logic      hint_valid_i,
    input btc_hint_t hint_i,

    // burst-group requests in, translated tasks out
    input  logic        group_valid_i,
    output logic        group_ready_o,
    input  group_req_t  group_i,
    output logic        task_valid_o,
    input  logic        task_ready_i,
    output group_task_t task_o,

    // sequence whose pages a running command remaps or releases, seen only by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input logic page_hold_valid_i,
    input seq_t page_hold_seq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // map port from fk_pgm
    input  logic     map_req_valid_i,
    output logic     map_req_ready_o,
    input  map_req_t map_req_i,
    output logic     map_rsp_valid_o,
    output map_rsp_t map_rsp_o,

    // line writes counted in issue order, of WRITEs and of POSTs apart
    output logic [WriteCountW-1:0] map_write_issued_o,
    output logic [WriteCountW-1:0] map_write_acked_o,
    output logic [WriteCountW-1:0] map_post_acked_o,

    // line reads and entry writes through fk_kvdma
    output logic       line_rd_valid_o,
    input  logic       line_rd_ready_i,
    output md_rd_req_t line_rd_o,
    input  logic       line_rd_rsp_valid_i,
    input  md_rd_rsp_t line_rd_rsp_i,
    output logic       line_wr_valid_o,
    input  logic       line_wr_ready_i,
    output md_wr_req_t line_wr_o,
    input  logic       line_wr_rsp_valid_i,
    // a failed write is counted by fk_kvdma
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_wr_rsp_t line_wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry writes of POSTs that write around the cache, on the write port's entry source
    output logic       post_wr_valid_o,
    input  logic       post_wr_ready_i,
    output md_wr_req_t post_wr_o,
    input  logic       post_wr_rsp_valid_i,
    // a failed write is counted by fk_kvdma
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_wr_rsp_t post_wr_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LineIdxW = $clog2(BtcLines);
  localparam int unsigned LineOfBlockW = BlockW - $clog2(BtLineEntries);
  localparam int unsigned EntryW = $clog2(BtLineEntries);
  localparam int unsigned NumTrackers = 16;
  localparam int unsigned TrackerW = $clog2(NumTrackers);
  localparam int unsigned WrCountW = TrackerW + 1;
  localparam int unsigned ScanW = $clog2(2 * NumContexts);
  localparam int unsigned EntryBits = PageW;
  localparam int unsigned ContextIdxW = $clog2(NumContexts);
  localparam int unsigned WriteRing = 2 * NumTrackers;
  localparam int unsigned WriteRingW = $clog2(WriteRing);

  typedef logic [LineIdxW-1:0] line_idx_t;
  typedef logic [LineOfBlockW-1:0] bt_line_t;
  typedef logic [WriteCountW-1:0] write_count_t;
  typedef logic [WriteRingW-1:0] write_slot_t;

  typedef enum logic [1:0] {
    LINE_FREE,
    LINE_FILL,
    LINE_VALID
  } line_state_e;

  // line tags
  line_state_e line_state_q[BtcLines];
  seq_t line_seq_q[BtcLines];
  bt_line_t line_tag_q[BtcLines];
  logic line_err_q[BtcLines];
  logic [WrCountW-1:0] line_pend_q[BtcLines];
  logic [NumContexts-1:0] line_pin_q[BtcLines];
  line_idx_t victim_ptr_q;

  // outstanding line reads and writes by tag
  logic [NumTrackers-1:0] rd_trk_valid_q;
  line_idx_t rd_trk_line_q[NumTrackers];
  logic [NumTrackers-1:0] wr_trk_valid_q;
  logic [NumTrackers-1:0] wr_trk_cached_q;
  line_idx_t wr_trk_line_q[NumTrackers];
  seq_t wr_trk_seq_q[NumTrackers];
  bt_line_t wr_trk_tag_q[NumTrackers];
  logic [NumTrackers-1:0] wr_trk_post_q;
  write_slot_t wr_trk_slot_q[NumTrackers];
  logic [NumTrackers-1:0] post_trk_valid_q;
  seq_t post_trk_seq_q[NumTrackers];
  bt_line_t post_trk_tag_q[NumTrackers];
  write_slot_t post_trk_slot_q[NumTrackers];

  // write numbers: issued, acknowledged in order, and acknowledged out of order
  write_count_t write_issued_q;
  write_count_t write_acked_q;
  logic [WriteRing-1:0] write_done_q;
  write_count_t post_issued_q;
  write_count_t post_acked_q;
  logic [WriteRing-1:0] post_done_q;

  // line read ahead for a newly accepted job, held by no context
  logic prefetch_valid_q;
  seq_t prefetch_seq_q;
  bt_line_t prefetch_line_q;

  // context windows
  logic [NumContexts-1:0] win_valid_q;
  seq_t win_seq_q[NumContexts];
  bt_line_t win_cur_q[NumContexts];
  block_t win_last_q[NumContexts];
  logic [ScanW-1:0] scan_q;

  // translation
  logic tr_valid_q;
  group_req_t tr_q;
  logic rd_valid_q;
  group_req_t rd_q;
  logic rd_err_q;
  logic task_valid_q;
  group_task_t task_q;

  // map port: reads and writes answered in order, posted writes beside them
  localparam int unsigned MainDepth = 8;
  localparam int unsigned MainPtrW = $clog2(MainDepth);

  map_req_t main_mem_q[MainDepth];
  logic [1:0] main_ahead_q[MainDepth];
  logic [MainDepth-1:0] main_used_q;
  logic [MainPtrW:0] main_wr_q;
  logic [MainPtrW:0] main_rd_q;
  logic main_full;
  logic main_valid;
  map_req_t main_head;
  logic main_posts_done;
  logic post_valid;
  map_req_t post_head;
  logic post_in_ready;
  logic [1:0] post_count;

  // map completion stage
  logic retire_valid_q;
  logic retire_main_q;
  logic retire_hit_q;
  logic retire_fresh_q;
  logic retire_err_q;
  map_req_t retire_req_q;
  line_idx_t retire_line_q;
  logic [HbmDataW-1:0] retire_data_q;
  logic map_rsp_valid_q;
  map_rsp_t map_rsp_q;

  // HBM requests
  logic line_rd_valid_q;
  md_rd_req_t line_rd_q;
  logic line_wr_valid_q;
  logic line_wr_post_q;
  md_wr_req_t line_wr_q;
  logic post_wr_valid_q;
  md_wr_req_t post_wr_q;

  // line RAM
  logic ram_req;
  logic ram_we;
  line_idx_t ram_addr;
  logic [HbmDataW-1:0] ram_wdata;
  logic [HbmDataW-1:0] ram_rdata;

  fk_ram_1rw #(
      .Width(HbmDataW),
      .Depth(BtcLines)
  ) u_lines (
      .clk_i,
      .req_i(ram_req),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // a block splits into its line and its entry in the line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bt_line_t line_of(block_t block);
    return block[BlockW-1-:LineOfBlockW];
  endfunction

  function automatic logic [EntryW-1:0] entry_of(block_t block);
    return block[EntryW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tag matches
  logic [BtcLines-1:0] tr_match;
  logic [BtcLines-1:0] main_match;
  logic [BtcLines-1:0] post_match;
  logic [BtcLines-1:0] map_busy;
  logic [BtcLines-1:0] scan_match;
  logic [BtcLines-1:0] prefetch_match;
  logic [BtcLines-1:0] line_valid;
  logic [BtcLines-1:0] line_free;
  logic [BtcLines-1:0] evictable;
  logic [ContextIdxW-1:0] scan_ctx;
  bt_line_t scan_line;
  logic scan_want;

  assign scan_ctx = scan_q[ScanW-1:1];
  assign scan_line = win_cur_q[scan_ctx] + bt_line_t'(scan_q[0]);
  assign scan_want = win_valid_q[scan_ctx] && (!scan_q[0] || (win_cur_q[scan_ctx] < line_of(
      win_last_q[scan_ctx]
  )));

  always_comb begin
    for (int l = 0; l < BtcLines; l++) begin
      line_valid[l] = line_state_q[l] == LINE_VALID;
      line_free[l] = line_state_q[l] == LINE_FREE;
      tr_match[l] = !line_free[l] && (line_seq_q[l] == tr_q.seq) &&
          (line_tag_q[l] == line_of(tr_q.block));
      main_match[l] = !line_free[l] && (line_seq_q[l] == main_head.seq) &&
          (line_tag_q[l] == line_of(main_head.block));
      post_match[l] = !line_free[l] && (line_seq_q[l] == post_head.seq) &&
          (line_tag_q[l] == line_of(post_head.block));
      map_busy[l] = (main_valid && main_match[l]) || (post_valid && post_match[l]) ||
          (retire_valid_q && retire_hit_q && (retire_line_q == line_idx_t'(l)));
      scan_match[l] = !line_free[l] && (line_seq_q[l] == win_seq_q[scan_ctx]) &&
          (line_tag_q[l] == scan_line);
      prefetch_match[l] = !line_free[l] && (line_seq_q[l] == prefetch_seq_q) &&
          (line_tag_q[l] == prefetch_line_q);
      evictable[l] = line_valid[l] && (line_pend_q[l] == '0) && (line_pin_q[l] == '0) &&
          !(tr_valid_q && tr_match[l]) && !map_busy[l];
    end
  end

  // a free line is taken first, else the next evictable line after the pointer
  logic [2*BtcLines-1:0] evict_twice;
  logic [BtcLines-1:0] evict_rot;
  logic victim_valid;
  line_idx_t victim;
  line_idx_t free_line;
  line_idx_t evict_offset;

  assign evict_twice = {evictable, evictable};
  assign evict_rot   = BtcLines'(evict_twice >> victim_ptr_q);

  always_comb begin
    free_line = '0;
    evict_offset = '0;
    for (int l = BtcLines - 1; l >= 0; l--) begin
      if (line_free[l]) free_line = line_idx_t'(l);
      if (evict_rot[l]) evict_offset = line_idx_t'(l);
    end
    victim_valid = (|line_free) || (|evictable);
    victim = (|line_free) ? free_line : victim_ptr_q + evict_offset;
  end

  // free tracker tags
  logic rd_tag_valid;
  logic [TrackerW-1:0] rd_tag;
  logic wr_tag_valid;
  logic [TrackerW-1:0] wr_tag;
  logic post_tag_valid;
  logic [TrackerW-1:0] post_tag;

  always_comb begin
    rd_tag   = '0;
    wr_tag   = '0;
    post_tag = '0;
    for (int k = NumTrackers - 1; k >= 0; k--) begin
      if (!rd_trk_valid_q[k]) rd_tag = TrackerW'(k);
      if (!wr_trk_valid_q[k]) wr_tag = TrackerW'(k);
      if (!post_trk_valid_q[k]) post_tag = TrackerW'(k);
    end
    rd_tag_valid   = !(&rd_trk_valid_q);
    wr_tag_valid   = !(&wr_trk_valid_q);
    post_tag_valid = !(&post_trk_valid_q);
  end

  // line allocation, one a cycle: translation miss, then map miss, then the line of a new job,
  // then the context windows
  logic alloc_ok;
  logic alloc_tr;
  logic alloc_map;
  logic alloc_prefetch;
  logic alloc_scan;
  logic alloc_fire;
  seq_t alloc_seq;
  bt_line_t alloc_line;
  logic [NumContexts-1:0] alloc_pin;

  logic alloc_blocked;

  assign alloc_ok = victim_valid && rd_tag_valid && (!line_rd_valid_q || line_rd_ready_i) &&
      !alloc_blocked;
  assign alloc_tr = tr_valid_q && !(|tr_match);
  assign alloc_map = main_valid && !(|main_match) && main_posts_done;
  assign alloc_prefetch = prefetch_valid_q && !(|prefetch_match);
  assign alloc_scan = scan_want && !(|scan_match);
  assign alloc_fire = alloc_ok && (alloc_tr || alloc_map || alloc_prefetch || alloc_scan);

  always_comb begin
    alloc_pin = '0;
    if (alloc_tr) begin
      alloc_seq = tr_q.seq;
      alloc_line = line_of(tr_q.block);
      alloc_pin[tr_q.members[0].ctx] = 1'b1;
    end else if (alloc_map) begin
      alloc_seq  = main_head.seq;
      alloc_line = line_of(main_head.block);
    end else if (alloc_prefetch) begin
      alloc_seq  = prefetch_seq_q;
      alloc_line = prefetch_line_q;
    end else begin
      alloc_seq = win_seq_q[scan_ctx];
      alloc_line = scan_line;
      alloc_pin[scan_ctx] = 1'b1;
    end
  end

  // map requests leave the request stage one a cycle, the ordered ones first
  logic main_hit;
  logic main_err;
  line_idx_t main_line;
  logic post_hit;
  logic post_filling;
  logic post_err;
  line_idx_t post_line;
  logic post_behind_main;
  logic post_droppable;
  logic post_rmw;
  logic post_direct;

  always_comb begin
    main_line = '0;
    post_line = '0;
    for (int l = BtcLines - 1; l >= 0; l--) begin
      if (main_match[l]) main_line = line_idx_t'(l);
      if (post_match[l]) post_line = line_idx_t'(l);
    end
  end

  assign main_hit = |(main_match & line_valid);
  assign main_err = line_err_q[main_line];
  assign post_hit = |(post_match & line_valid);
  assign post_filling = |(post_match & ~line_valid);
  assign post_err = line_err_q[post_line];
  always_comb begin
    post_behind_main = 1'b0;
    for (int k = 0; k < MainDepth; k++) begin
      post_behind_main = post_behind_main || (main_used_q[k] && (main_ahead_q[k] == '0) &&
          (main_mem_q[k].seq == post_head.seq) &&
          (line_of(main_mem_q[k].block) == line_of(post_head.block)));
    end
  end

  // a posted write drops an idle line and writes around it, so a hit costs no line RAM cycle
  assign post_droppable = (line_pend_q[post_line] == '0) && (line_pin_q[post_line] == '0) &&
      !(tr_valid_q && tr_match[post_line]) && !(retire_valid_q && retire_hit_q && (retire_line_q == post_line));
  assign post_rmw = post_hit && !post_err && !post_droppable;

  // line RAM port: fills, then map writes, then translations, then map reads
  logic fill_write;
  line_idx_t fill_line;
  logic retire_done;
  logic retire_write;
  logic retire_ram_write;
  logic retire_free;
  logic tr_hit;
  line_idx_t tr_line;
  logic tr_read;
  logic main_go;
  logic post_go;
  logic post_through;
  logic map_read;
  line_idx_t map_read_line;

  assign fill_write = line_rd_rsp_valid_i;
  assign fill_line  = rd_trk_line_q[line_rd_rsp_i.tag];

  // a stream stops issuing while a whole ring of its numbers waits to be passed in order
  logic write_ring_free;
  logic post_ring_free;
  logic number_free;
  write_slot_t ack_slot;

  assign write_ring_free = (write_issued_q - write_acked_q) < write_count_t'(WriteRing);
  assign post_ring_free = (post_issued_q - post_acked_q) < write_count_t'(WriteRing);
  assign number_free = retire_main_q ? write_ring_free : post_ring_free;
  assign ack_slot = wr_trk_slot_q[line_wr_rsp_i.tag];

  // completion: an answer, a line write and an HBM write, whichever the request needs
  assign retire_write = retire_req_q.op != MAP_READ && !(retire_main_q && retire_err_q);
  assign retire_done = retire_valid_q && !retire_fresh_q && (!retire_write || (wr_tag_valid &&
      number_free && (!line_wr_valid_q || line_wr_ready_i) && !(retire_hit_q && fill_write)));
  assign retire_ram_write = retire_done && retire_write && retire_hit_q;
  assign retire_free = !retire_valid_q || retire_done;

  assign tr_hit = tr_valid_q && (|(tr_match & line_valid));
  assign tr_read = tr_hit && !fill_write && !retire_ram_write && !rd_valid_q &&
      (!task_valid_q || task_ready_i);

  // a line read in the completion stage is not read again before it is written
  logic ram_read_free;

  assign ram_read_free = !fill_write && !retire_ram_write && !tr_read;
  assign main_go = main_valid && main_posts_done && main_hit && retire_free && ram_read_free &&
      !(retire_valid_q && retire_hit_q && (retire_line_q == main_line));
  assign post_through = !post_hit || post_err || post_droppable;

  // A POST that writes around the cache goes straight to its own write register, so it never
  // waits behind a READ or WRITE in the completion stage or on the line-write source. The two
  // kinds of POST never pass each other, so posts leave fk_btc in queue order.
  assign post_direct = post_valid && post_through && !post_filling && !post_behind_main &&
      !(retire_valid_q && !retire_main_q) && !(line_wr_valid_q && line_wr_post_q) &&
      post_tag_valid && post_ring_free && (!post_wr_valid_q || post_wr_ready_i);
  assign post_go = post_valid && post_rmw && !main_go && !post_filling && !post_behind_main &&
      !post_wr_valid_q && retire_free && ram_read_free &&
      !(retire_valid_q && retire_hit_q && (retire_line_q == post_line));
  assign map_read = main_go || (post_go && post_rmw);
  assign map_read_line = main_go ? main_line : post_line;

  always_comb begin
    tr_line = '0;
    for (int l = BtcLines - 1; l >= 0; l--) begin
      if (tr_match[l]) tr_line = line_idx_t'(l);
    end
  end

  // a line is not read from HBM while a write to it is on its way, so the fill is never stale
  logic [NumTrackers-1:0] trk_blocks;
  logic [NumTrackers-1:0] post_trk_blocks;

  always_comb begin
    for (int k = 0; k < NumTrackers; k++) begin
      trk_blocks[k] = wr_trk_valid_q[k] && (wr_trk_seq_q[k] == alloc_seq) &&
          (wr_trk_tag_q[k] == alloc_line);
      post_trk_blocks[k] = post_trk_valid_q[k] && (post_trk_seq_q[k] == alloc_seq) &&
          (post_trk_tag_q[k] == alloc_line);
    end
    alloc_blocked = (|trk_blocks) || (|post_trk_blocks) ||
        (retire_valid_q && retire_write && (retire_req_q.seq == alloc_seq) && (line_of(
        retire_req_q.block) == alloc_line)) ||
        (post_direct && (post_head.seq == alloc_seq) && (line_of(post_head.block) == alloc_line));
  end

  // merged line of a write, or the entry alone for a write around the cache
  logic [HbmDataW-1:0] map_merged;
  logic [HbmDataW-1:0] retire_entry_data;
  logic [HbmDataW-1:0] post_entry_data;
  always_comb begin
    map_merged = ram_rdata;
    map_merged[32'(entry_of(retire_req_q.block))*EntryBits+:EntryBits] = retire_req_q.page;
    retire_entry_data = '0;
    retire_entry_data[32'(entry_of(retire_req_q.block))*EntryBits+:EntryBits] = retire_req_q.page;
    post_entry_data = '0;
    post_entry_data[32'(entry_of(post_head.block))*EntryBits+:EntryBits] = post_head.page;
  end

  always_comb begin
    ram_req = fill_write || retire_ram_write || tr_read || map_read;
    ram_we = fill_write || retire_ram_write;
    ram_wdata = fill_write ? line_rd_rsp_i.data : retire_data_q;
    if (fill_write) begin
      ram_addr = fill_line;
    end else if (retire_ram_write) begin
      ram_addr = retire_line_q;
    end else if (tr_read) begin
      ram_addr = tr_line;
    end else begin
      ram_addr = map_read_line;
    end
  end

  // The map request is taken into a register of its own, where it waits for its buffer, so
  // that map_req_ready_o depends on no input of the channel.
  logic map_valid_q;
  map_req_t map_q;
  logic map_take;

  assign map_take = map_valid_q && ((map_q.op == MAP_POST) ? post_in_ready : !main_full);
  assign map_req_ready_o = !map_valid_q || map_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= 1'b0;
    end else if (map_req_ready_o) begin
      map_valid_q <= map_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_req_valid_i && map_req_ready_o) begin
      map_q <= map_req_i;
    end
  end

  // posted writes
  fk_fifo #(
      .Width($bits(map_req_t)),
      .Depth(2),
      .AcceptOnPop(1'b0)
  ) u_post_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (map_take && (map_q.op == MAP_POST)),
      .in_ready_o (post_in_ready),
      .in_data_i  (map_q),
      .out_valid_o(post_valid),
      .out_ready_i(post_go || post_direct),
      .out_data_o (post_head),
      .count_o    (post_count)
  );

  // Ordered requests wait in a queue as deep as the requests that fk_pgm may have unanswered,
  // so a READ or WRITE waiting for its line never holds the input register against POSTs. Each
  // entry counts the POSTs taken before it that have not yet left, which must leave first.

  assign main_valid = main_wr_q != main_rd_q;
  assign main_full = (main_wr_q - main_rd_q) == (MainPtrW + 1)'(MainDepth);
  assign main_head = main_mem_q[main_rd_q[MainPtrW-1:0]];
  assign main_posts_done = main_ahead_q[main_rd_q[MainPtrW-1:0]] == '0;

  always_ff @(posedge clk_i) begin
    if (map_take && (map_q.op != MAP_POST)) begin
      main_mem_q[main_wr_q[MainPtrW-1:0]] <= map_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_wr_q   <= '0;
      main_rd_q   <= '0;
      main_used_q <= '0;
      for (int k = 0; k < MainDepth; k++) begin
        main_ahead_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < MainDepth; k++) begin
        if ((post_go || post_direct) && (main_ahead_q[k] != '0)) begin
          main_ahead_q[k] <= main_ahead_q[k] - 1'b1;
        end
      end
      if (map_take && (map_q.op != MAP_POST)) begin
        main_wr_q <= main_wr_q + 1'b1;
        main_used_q[main_wr_q[MainPtrW-1:0]] <= 1'b1;
        main_ahead_q[main_wr_q[MainPtrW-1:0]] <= post_count - 2'(post_go || post_direct);
      end
      if (main_go) begin
        main_rd_q <= main_rd_q + 1'b1;
        main_used_q[main_rd_q[MainPtrW-1:0]] <= 1'b0;
      end
    end
  end

  // window movement from translated groups
  ctx_t tr_ctx;
  logic win_move;
  logic win_end;

  assign tr_ctx   = tr_q.members[0].ctx;
  assign win_move = tr_read && win_valid_q[tr_ctx] && (line_of(tr_q.block) != win_cur_q[tr_ctx]);
  assign win_end  = tr_read && tr_q.last_group && (tr_q.block == win_last_q[tr_ctx]);

  logic [NumContexts-1:0] pin_clear;
  logic [NumContexts-1:0] scan_pin;
  logic window_hint;

  assign window_hint = hint_valid_i && !hint_i.prefetch;

  always_comb begin
    pin_clear = '0;
    if (win_move || win_end) pin_clear[tr_ctx] = 1'b1;
    if (window_hint) pin_clear[hint_i.ctx] = 1'b1;
    scan_pin = '0;
    scan_pin[scan_ctx] = scan_want && !(window_hint && (hint_i.ctx == ctx_t'(scan_ctx)));
  end

  assign group_ready_o = !tr_valid_q;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < BtcLines; l++) begin
        line_state_q[l] <= LINE_FREE;
        line_seq_q[l]   <= '0;
        line_tag_q[l]   <= '0;
        line_err_q[l]   <= 1'b0;
        line_pend_q[l]  <= '0;
        line_pin_q[l]   <= '0;
      end
      for (int k = 0; k < NumTrackers; k++) begin
        rd_trk_line_q[k] <= '0;
        wr_trk_line_q[k] <= '0;
        wr_trk_seq_q[k] <= '0;
        wr_trk_tag_q[k] <= '0;
        wr_trk_slot_q[k] <= '0;
        post_trk_seq_q[k] <= '0;
        post_trk_tag_q[k] <= '0;
        post_trk_slot_q[k] <= '0;
      end
      for (int c = 0; c < NumContexts; c++) begin
        win_seq_q[c]  <= '0;
        win_cur_q[c]  <= '0;
        win_last_q[c] <= '0;
      end
      prefetch_valid_q <= 1'b0;
      prefetch_seq_q <= '0;
      prefetch_line_q <= '0;
      rd_trk_valid_q <= '0;
      wr_trk_valid_q <= '0;
      wr_trk_cached_q <= '0;
      wr_trk_post_q <= '0;
      post_trk_valid_q <= '0;
      write_issued_q <= '0;
      write_acked_q <= '0;
      write_done_q <= '0;
      post_issued_q <= '0;
      post_acked_q <= '0;
      post_done_q <= '0;
      win_valid_q <= '0;
      victim_ptr_q <= '0;
      scan_q <= '0;
      tr_valid_q <= 1'b0;
      tr_q <= '0;
      rd_valid_q <= 1'b0;
      rd_q <= '0;
      rd_err_q <= 1'b0;
      task_valid_q <= 1'b0;
      task_q <= '0;
      retire_valid_q <= 1'b0;
      retire_main_q <= 1'b0;
      retire_hit_q <= 1'b0;
      retire_fresh_q <= 1'b0;
      retire_err_q <= 1'b0;
      retire_req_q <= '0;
      retire_line_q <= '0;
      retire_data_q <= '0;
      map_rsp_valid_q <= 1'b0;
      map_rsp_q <= '0;
      line_rd_valid_q <= 1'b0;
      line_rd_q <= '0;
      line_wr_valid_q <= 1'b0;
      line_wr_post_q <= 1'b0;
      line_wr_q <= '0;
      post_wr_valid_q <= 1'b0;
      post_wr_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
      map_rsp_valid_q <= 1'b0;

      // pins held by context windows
      for (int l = 0; l < BtcLines; l++) begin
        for (int c = 0; c < NumContexts; c++) begin
          if (pin_clear[c]) begin
            line_pin_q[l][c] <= 1'b0;
          end else if (scan_pin[c] && scan_match[l]) begin
            line_pin_q[l][c] <= 1'b1;
          end
        end
      end

      // windows
      if (win_end) begin
        win_valid_q[tr_ctx] <= 1'b0;
      end else if (win_move) begin
        win_cur_q[tr_ctx] <= line_of(tr_q.block);
      end
      if (window_hint) begin
        win_valid_q[hint_i.ctx] <= 1'b1;
        win_seq_q[hint_i.ctx]   <= hint_i.seq;
        win_cur_q[hint_i.ctx]   <= line_of(hint_i.first_block);
        win_last_q[hint_i.ctx]  <= hint_i.last_block;
      end

      // a newer job's line replaces one not yet read, which is only a hint
      if (hint_valid_i && hint_i.prefetch) begin
        prefetch_valid_q <= 1'b1;
        prefetch_seq_q   <= hint_i.seq;
        prefetch_line_q  <= line_of(hint_i.first_block);
      end else if (prefetch_valid_q && ((|prefetch_match) || (alloc_fire && !alloc_tr &&
                                                                !alloc_map))) begin
        prefetch_valid_q <= 1'b0;
      end

      // allocation and line read
      if (line_rd_valid_q && line_rd_ready_i) begin
        line_rd_valid_q <= 1'b0;
      end
      if (alloc_fire) begin
        line_state_q[victim] <= LINE_FILL;
        line_seq_q[victim] <= alloc_seq;
        line_tag_q[victim] <= alloc_line;
        line_err_q[victim] <= 1'b0;
        line_pin_q[victim] <= alloc_pin & ~pin_clear;
        rd_trk_valid_q[rd_tag] <= 1'b1;
        rd_trk_line_q[rd_tag] <= victim;
        line_rd_valid_q <= 1'b1;
        line_rd_q.addr <= global_cfg_i.bt_base + hbm_addr_t'({alloc_seq, alloc_line, 6'b0});
        line_rd_q.tag <= 4'(rd_tag);
        if (!(|line_free)) begin
          victim_ptr_q <= victim + 1'b1;
        end
      end

      // line fill
      if (fill_write) begin
        rd_trk_valid_q[line_rd_rsp_i.tag] <= 1'b0;
        line_state_q[fill_line] <= LINE_VALID;
        line_err_q[fill_line] <= line_rd_rsp_i.error;
      end

      // translation
      if (group_valid_i && group_ready_o) begin
        tr_valid_q <= 1'b1;
        tr_q <= group_i;
      end else if (tr_read) begin
        tr_valid_q <= 1'b0;
      end
      rd_valid_q <= tr_read;
      if (tr_read) begin
        rd_q <= tr_q;
        rd_err_q <= line_err_q[tr_line];
        // a failed line is read again by the next group instead of failing every later one
        if (line_err_q[tr_line] && (line_pend_q[tr_line] == '0) && !map_busy[tr_line]) begin
          line_state_q[tr_line] <= LINE_FREE;
        end
      end
      if (rd_valid_q) begin
        task_valid_q <= 1'b1;
        task_q.req   <= rd_q;
        task_q.error <= rd_err_q;
        task_q.page  <= rd_err_q ? '0 : ram_rdata[32'(entry_of(rd_q.block))*EntryBits+:EntryBits];
      end else if (task_ready_i) begin
        task_valid_q <= 1'b0;
      end

      // write acknowledgements
      if (line_wr_rsp_valid_i) begin
        wr_trk_valid_q[line_wr_rsp_i.tag] <= 1'b0;
        if (wr_trk_post_q[line_wr_rsp_i.tag]) begin
          post_done_q[ack_slot] <= 1'b1;
        end else begin
          write_done_q[ack_slot] <= 1'b1;
        end
      end
      if (post_wr_rsp_valid_i) begin
        post_trk_valid_q[post_wr_rsp_i.tag] <= 1'b0;
        post_done_q[post_trk_slot_q[post_wr_rsp_i.tag]] <= 1'b1;
      end

      // in-order acknowledgement, one number a cycle
      if (write_acked_q != write_issued_q && write_done_q[write_slot_t'(write_acked_q)]) begin
        write_done_q[write_slot_t'(write_acked_q)] <= 1'b0;
        write_acked_q <= write_acked_q + 1'b1;
      end
      if (post_acked_q != post_issued_q && post_done_q[write_slot_t'(post_acked_q)]) begin
        post_done_q[write_slot_t'(post_acked_q)] <= 1'b0;
        post_acked_q <= post_acked_q + 1'b1;
      end
      for (int l = 0; l < BtcLines; l++) begin
        line_pend_q[l] <= line_pend_q[l] +
            WrCountW'(retire_ram_write && (retire_line_q == line_idx_t'(l))) -
            WrCountW'(line_wr_rsp_valid_i && wr_trk_cached_q[line_wr_rsp_i.tag] &&
                      (wr_trk_line_q[line_wr_rsp_i.tag] == line_idx_t'(l)));
      end
      if (line_wr_valid_q && line_wr_ready_i) begin
        line_wr_valid_q <= 1'b0;
      end

      // request stage
      // posts taken before an ordered request leave first
      if (post_direct && post_hit && !post_err && post_droppable) begin
        line_state_q[post_line] <= LINE_FREE;
      end

      // entry writes around the cache
      if (post_wr_valid_q && post_wr_ready_i) begin
        post_wr_valid_q <= 1'b0;
      end
      if (post_direct) begin
        post_trk_valid_q[post_tag] <= 1'b1;
        post_trk_seq_q[post_tag] <= post_head.seq;
        post_trk_tag_q[post_tag] <= line_of(post_head.block);
        post_trk_slot_q[post_tag] <= write_slot_t'(post_issued_q);
        post_issued_q <= post_issued_q + 1'b1;
        post_wr_valid_q <= 1'b1;
        post_wr_q.addr <= global_cfg_i.bt_base + hbm_addr_t'({post_head.seq, line_of(
            post_head.block
        ), 6'b0});
        post_wr_q.strb <= HbmStrbW'(2'b11) << (2 * 32'(entry_of(post_head.block)));
        post_wr_q.data <= post_entry_data;
        post_wr_q.tag <= 4'(post_tag);
      end

      // completion stage
      if (main_go || post_go) begin
        retire_valid_q <= 1'b1;
        retire_main_q  <= main_go;
        retire_req_q   <= main_go ? main_head : post_head;
        retire_hit_q   <= map_read;
        retire_fresh_q <= map_read;
        retire_line_q  <= map_read_line;
        retire_err_q   <= main_go && main_err;
      end else if (retire_done) begin
        retire_valid_q <= 1'b0;
      end else if (retire_valid_q) begin
        retire_fresh_q <= 1'b0;
      end
      if (retire_valid_q && retire_fresh_q) begin
        retire_data_q <= (retire_req_q.op == MAP_READ) ? ram_rdata : map_merged;
      end

      if (retire_done && retire_write) begin
        wr_trk_valid_q[wr_tag] <= 1'b1;
        wr_trk_cached_q[wr_tag] <= retire_hit_q;
        wr_trk_line_q[wr_tag] <= retire_line_q;
        wr_trk_seq_q[wr_tag] <= retire_req_q.seq;
        wr_trk_tag_q[wr_tag] <= line_of(retire_req_q.block);
        wr_trk_post_q[wr_tag] <= !retire_main_q;
        if (retire_main_q) begin
          wr_trk_slot_q[wr_tag] <= write_slot_t'(write_issued_q);
          write_issued_q <= write_issued_q + 1'b1;
        end else begin
          wr_trk_slot_q[wr_tag] <= write_slot_t'(post_issued_q);
          post_issued_q <= post_issued_q + 1'b1;
        end
        line_wr_valid_q <= 1'b1;
        line_wr_post_q <= !retire_main_q;
        line_wr_q.addr <= global_cfg_i.bt_base + hbm_addr_t'({retire_req_q.seq, line_of(
            retire_req_q.block
        ), 6'b0});
        line_wr_q.strb <= HbmStrbW'(2'b11) << (2 * 32'(entry_of(retire_req_q.block)));
        line_wr_q.data <= retire_hit_q ? retire_data_q : retire_entry_data;
        line_wr_q.tag <= 4'(wr_tag);
      end
      if (retire_done && retire_main_q) begin
        map_rsp_valid_q <= 1'b1;
        map_rsp_q.error <= retire_err_q;
        map_rsp_q.page <= (retire_req_q.op == MAP_READ) ? retire_data_q[32'(entry_of(
            retire_req_q.block
        ))*EntryBits+:EntryBits] : retire_req_q.page;
        // a failed line is dropped so the next access reads it again
        if (retire_err_q && (line_pend_q[retire_line_q] == '0) && !(tr_valid_q && tr_match[retire_line_q])) begin
          line_state_q[retire_line_q] <= LINE_FREE;
        end
      end
    end
  end

  assign map_rsp_valid_o = map_rsp_valid_q;
  assign map_rsp_o = map_rsp_q;
  assign task_valid_o = task_valid_q;
  assign task_o = task_q;
  assign line_rd_valid_o = line_rd_valid_q;
  assign line_rd_o = line_rd_q;
  assign line_wr_valid_o = line_wr_valid_q;
  assign line_wr_o = line_wr_q;
  assign post_wr_valid_o = post_wr_valid_q;
  assign post_wr_o = post_wr_q;
  assign map_write_issued_o = write_issued_q;
  assign map_write_acked_o = write_acked_q;
  assign map_post_acked_o = post_acked_q;

  `FK_ASSERT_HANDSHAKE(group_hs, group_valid_i, group_ready_o, group_i)
  `FK_ASSERT_HANDSHAKE(map_req_hs, map_req_valid_i, map_req_ready_o, map_req_i)
  `FK_ASSERT_HANDSHAKE(task_hs, task_valid_o, task_ready_i, task_o)
  `FK_ASSERT_HANDSHAKE(line_rd_hs, line_rd_valid_o, line_rd_ready_i, line_rd_o)
  `FK_ASSERT_HANDSHAKE(line_wr_hs, line_wr_valid_o, line_wr_ready_i, line_wr_o)
  `FK_ASSERT(
      line_rd_rsp_expected,
      line_rd_rsp_valid_i |-> rd_trk_valid_q[line_rd_rsp_i.tag] && (line_state_q[rd_trk_line_q[line_rd_rsp_i.tag]] == LINE_FILL))
  `FK_ASSERT(line_wr_rsp_expected, line_wr_rsp_valid_i |-> wr_trk_valid_q[line_wr_rsp_i.tag])
  `FK_ASSERT(write_ack_once,
             line_wr_rsp_valid_i && !wr_trk_post_q[line_wr_rsp_i.tag] |-> !write_done_q[ack_slot])
  `FK_ASSERT(post_ack_once,
             line_wr_rsp_valid_i && wr_trk_post_q[line_wr_rsp_i.tag] |-> !post_done_q[ack_slot])
  `FK_ASSERT(write_numbers_in_ring,
             32'(write_count_t'(write_issued_q - write_acked_q)) <= WriteRing)
  `FK_ASSERT(post_numbers_in_ring, 32'(write_count_t'(post_issued_q - post_acked_q)) <= WriteRing)
  `FK_ASSERT(tr_single_match, $onehot0(tr_match))
  `FK_ASSERT(main_single_match, $onehot0(main_match))
  `FK_ASSERT(post_single_match, $onehot0(post_match))
  `FK_ASSERT(map_write_tracked, retire_done && retire_write |-> wr_tag_valid)
  `FK_ASSERT(map_read_not_written, map_read |-> !ram_we)
  `FK_ASSERT(post_no_refill, post_go || post_direct |-> !post_filling)
  `FK_ASSERT_HANDSHAKE(post_wr_hs, post_wr_valid_o, post_wr_ready_i, post_wr_o)
  `FK_ASSERT(post_wr_rsp_expected, post_wr_rsp_valid_i |-> post_trk_valid_q[post_wr_rsp_i.tag])
  `FK_ASSERT(post_direct_ack_once,
             post_wr_rsp_valid_i |-> !post_done_q[post_trk_slot_q[post_wr_rsp_i.tag]])
  `FK_ASSERT(post_one_path, !(post_go && post_direct))
  `FK_ASSERT(main_leaves_after_its_posts, main_go |-> main_posts_done)
  `FK_ASSERT(post_go_rmw_only, post_go |-> post_rmw)
  `FK_ASSERT_KNOWN(post_wr_rsp_valid_known, post_wr_rsp_valid_i)
  `FK_ASSERT(victim_not_busy,
             alloc_fire |-> (line_pend_q[victim] == '0) && (line_state_q[victim] != LINE_FILL))
  `FK_ASSERT(group_member_leads, group_valid_i |-> group_i.members[0].valid)
  `FK_ASSERT(no_translation_of_held_sequence,
             tr_read |-> !(page_hold_valid_i && (tr_q.seq == page_hold_seq_i)))
  `FK_ASSERT_KNOWN(line_rd_rsp_valid_known, line_rd_rsp_valid_i)
  `FK_ASSERT_KNOWN(line_wr_rsp_valid_known, line_wr_rsp_valid_i)
  `FK_ASSERT_KNOWN(map_req_valid_known, map_req_valid_i)

endmodule
