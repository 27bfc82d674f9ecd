`include "fk_assert.svh"

module fk_pgm_walk
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned MaxOutstanding = 4,
    parameter int unsigned MaxReads = MaxOutstanding
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      start_i,
    input  walk_req_t req_i,
    output logic      done_o,
    output logic      map_error_o,

    // block-table map port, answered in order
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // record pipeline
    output logic uop_valid_o,
    input  logic uop_ready_i,
    output uop_t uop_o,
    input  logic uop_rsp_valid_i
);

  localparam int unsigned CountW = $clog2(MaxOutstanding + 1);
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);

  typedef logic [BlockW:0] block_count_t;
  typedef logic [CountW-1:0] out_count_t;

  typedef struct packed {
    logic   read;
    logic   epoch;
    block_t block;
    page_t  page;
  } sent_t;

  typedef struct packed {
    block_t block;
    page_t  page;
  } write_t;

  // operation waiting for the pipeline, completed from the request at its issue
  typedef struct packed {
    page_t page;
    logic  pin;
  } pending_t;

  logic active_q;
  walk_req_t req_q;
  block_count_t issued_q;
  block_count_t answered_q;
  logic epoch_q;
  logic map_error_q;
  logic [SpecEntries-1:0] old_left_q;
  logic [$clog2(4 * MaxOutstanding + 1)-1:0] in_pipe_q;

  logic ascending;
  block_t issue_block;
  logic slot_free;
  logic load_read;
  logic load_write;
  logic map_fire;
  logic uop_fire;
  logic blocks_done;
  logic old_push;
  logic [$clog2(SpecEntries)-1:0] old_index;

  // request waiting for the map port
  logic pend_valid_q;
  sent_t pend_q;
  seq_t pend_seq_q;

  // requests in flight, oldest first
  logic sent_in_ready;
  logic sent_out_valid;
  sent_t sent_head;
  logic [ReadCountW-1:0] sent_count;
  out_count_t reads_in_flight_q;
  logic [CountW:0] reads_total;

  // operations waiting for the pipeline and FORK entries waiting for the map port
  logic uop_in_valid;
  logic uop_in_ready;
  pending_t uop_in;
  pending_t uop_head;
  logic uop_out_valid;
  out_count_t uop_count;
  logic write_in_valid;
  logic write_in_ready;
  write_t write_in;
  logic write_out_valid;
  write_t write_head;
  out_count_t write_count;

  logic rsp_current;
  logic rsp_read_ok;
  logic rsp_read_failed;
  logic write_failed;

  assign ascending = (req_q.op == WALK_FORK) || (req_q.op == WALK_PIN);
  assign issue_block = ascending ? block_t'(req_q.first + issued_q) :
      block_t'(req_q.first - issued_q);

  // every read in flight keeps a place in both queues behind it
  assign reads_total = (CountW + 1)'(reads_in_flight_q) + (CountW + 1)'(pend_valid_q && pend_q.read);
  assign slot_free = !pend_valid_q || map_ready_i;
  assign load_write = active_q && slot_free && write_out_valid;
  assign load_read = active_q && slot_free && !write_out_valid && !rsp_read_failed &&
      !(|old_left_q) && issued_q < req_q.count && 32'(sent_count) + 32'(pend_valid_q) < MaxReads &&
      32'(reads_total) + 32'(uop_count) < MaxOutstanding &&
      32'(sent_count) + 32'(pend_valid_q) + 32'(write_count) < MaxReads;

  assign map_valid_o = pend_valid_q;
  assign map_o.op = pend_q.read ? MAP_READ : MAP_WRITE;
  assign map_o.seq = pend_seq_q;
  assign map_o.block = pend_q.block;
  assign map_o.page = pend_q.page;
  assign map_fire = map_valid_o && map_ready_i;

  fk_fifo #(
      .Width($bits(sent_t)),
      .Depth(MaxReads)
  ) u_sent (
      .clk_i,
      .rst_ni,
      .in_valid_i (map_fire),
      .in_ready_o (sent_in_ready),
      .in_data_i  (pend_q),
      .out_valid_o(sent_out_valid),
      .out_ready_i(map_rsp_valid_i),
      .out_data_o (sent_head),
      .count_o    (sent_count)
  );

  // answers of an older epoch belong to reads issued after a failed one, and are dropped
  assign rsp_current = map_rsp_valid_i && sent_head.read && sent_head.epoch == epoch_q;
  assign rsp_read_ok = rsp_current && !map_rsp_i.error;
  assign rsp_read_failed = rsp_current && map_rsp_i.error;
  assign write_failed = map_rsp_valid_i && !sent_head.read && map_rsp_i.error;

  // superseded pages of a freed sequence, ahead of its blocks
  // A superseded page can be a tree node below the page of an earlier block, so it is released
  // before any block to keep that parent behind it on the LRU list.
  assign blocks_done = answered_q == req_q.count;
  always_comb begin
    old_index = '0;
    for (int i = SpecEntries - 1; i >= 0; i--) begin
      if (old_left_q[i]) begin
        old_index = ($clog2(SpecEntries))'(i);
      end
    end
  end
  assign old_push = active_q && (|old_left_q) && 32'(uop_count) < MaxOutstanding;

  always_comb begin
    uop_in.page = map_rsp_i.page;
    uop_in.pin  = block_count_t'(sent_head.block) < req_q.pinned_blocks;
    if (old_push) begin
      uop_in.page = req_q.spec[old_index].old_page;
      uop_in.pin  = 1'b0;
    end
  end
  assign uop_in_valid = rsp_read_ok || old_push;

  fk_fifo #(
      .Width($bits(pending_t)),
      .Depth(MaxOutstanding)
  ) u_uops (
      .clk_i,
      .rst_ni,
      .in_valid_i (uop_in_valid),
      .in_ready_o (uop_in_ready),
      .in_data_i  (uop_in),
      .out_valid_o(uop_out_valid),
      .out_ready_i(uop_ready_i),
      .out_data_o (uop_head),
      .count_o    (uop_count)
  );

  // the request stays unchanged for the whole walk
  always_comb begin
    uop_o = '0;
    uop_o.src = SRC_CMD;
    uop_o.tenant = req_q.tenant;
    uop_o.page = uop_head.page;
    unique case (req_q.op)
      WALK_FREE: begin
        uop_o.ref_dec = 1'b1;
        uop_o.charge_dec = 1'b1;
        uop_o.pin_dec = uop_head.pin;
      end
      WALK_FORK: begin
        uop_o.ref_inc = 1'b1;
        uop_o.charge_inc = 1'b1;
      end
      WALK_PIN: uop_o.pin_inc = 1'b1;
      default:  uop_o.pin_dec = 1'b1;
    endcase
  end

  assign uop_valid_o = uop_out_valid;
  assign uop_fire = uop_valid_o && uop_ready_i;

  // a write whose line could not be read goes back to the queue
  assign write_in_valid = (rsp_read_ok && req_q.op == WALK_FORK) || write_failed;
  assign write_in = '{
          block: sent_head.block,
          page: write_failed ? sent_head.page : map_rsp_i.page
      };

  fk_fifo #(
      .Width($bits(write_t)),
      .Depth(MaxOutstanding)
  ) u_writes (
      .clk_i,
      .rst_ni,
      .in_valid_i (write_in_valid),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_in),
      .out_valid_o(write_out_valid),
      .out_ready_i(load_write),
      .out_data_o (write_head),
      .count_o    (write_count)
  );

  assign done_o = active_q && blocks_done && !(|old_left_q) && !pend_valid_q && !sent_out_valid &&
      !uop_out_valid && !write_out_valid && in_pipe_q == '0;
  assign map_error_o = map_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      req_q <= '0;
      issued_q <= '0;
      answered_q <= '0;
      epoch_q <= 1'b0;
      map_error_q <= 1'b0;
      old_left_q <= '0;
      in_pipe_q <= '0;
      reads_in_flight_q <= '0;
      pend_valid_q <= 1'b0;
      pend_q <= '0;
      pend_seq_q <= '0;
    end else begin
      if (load_write) begin
        pend_valid_q <= 1'b1;
        pend_q <= '{read: 1'b0, epoch: epoch_q, block: write_head.block, page: write_head.page};
        pend_seq_q <= req_q.seq_dst;
      end else if (load_read) begin
        pend_valid_q <= 1'b1;
        pend_q <= '{read: 1'b1, epoch: epoch_q, block: issue_block, page: '0};
        pend_seq_q <= req_q.seq;
      end else if (map_fire) begin
        pend_valid_q <= 1'b0;
      end

      if (start_i) begin
        active_q <= 1'b1;
        req_q <= req_i;
        issued_q <= '0;
        answered_q <= '0;
        map_error_q <= 1'b0;
        old_left_q <= (req_i.op == WALK_FREE) ? req_i.spec_valid : '0;
        for (int i = 0; i < SpecEntries; i++) begin
          if (!req_i.spec[i].old_valid) begin
            old_left_q[i] <= 1'b0;
          end
        end
      end else if (done_o) begin
        active_q <= 1'b0;
      end

      reads_in_flight_q <= reads_in_flight_q + out_count_t'(map_fire && pend_q.read) -
          out_count_t'(map_rsp_valid_i && sent_head.read);

      // a failed read restarts the walk at its block, so releases keep their order
      if (write_failed) begin
        map_error_q <= 1'b1;
      end
      if (rsp_read_failed) begin
        map_error_q <= 1'b1;
        epoch_q <= !epoch_q;
        issued_q <= answered_q;
      end else if (load_read) begin
        issued_q <= issued_q + block_count_t'(1);
      end
      if (rsp_read_ok) begin
        answered_q <= answered_q + block_count_t'(1);
      end

      if (old_push) begin
        old_left_q[old_index] <= 1'b0;
      end

      in_pipe_q <= in_pipe_q + ($bits(in_pipe_q))'(uop_fire) - ($bits(in_pipe_q))'(uop_rsp_valid_i);
    end
  end

  logic unused;
  assign unused = ^{Build, sent_in_ready, map_rsp_i.page, req_q.spec_valid};

  // A FREE, and the release of a failed lookup, releases its blocks from the last to the first, so
  // a node that the lookup inserted has no child left when its own block is released.
  logic released_any_q;
  block_t released_last_q;
  logic release_read;

  assign release_read = rsp_read_ok && req_q.op == WALK_FREE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_any_q  <= 1'b0;
      released_last_q <= '0;
    end else if (start_i) begin
      released_any_q <= 1'b0;
    end else if (release_read) begin
      released_any_q  <= 1'b1;
      released_last_q <= sent_head.block;
    end
  end

  `FK_ASSERT(free_last_block_first, release_read && !released_any_q |->
             block_count_t'(sent_head.block) == req_q.first)
  `FK_ASSERT(free_descending, release_read && released_any_q |->
             sent_head.block == released_last_q - block_t'(1))
  `FK_ASSERT(sent_no_overflow, map_fire |-> sent_in_ready)
  `FK_ASSERT(uop_no_overflow, uop_in_valid |-> uop_in_ready)
  `FK_ASSERT(write_no_overflow, write_in_valid |-> write_in_ready)
  `FK_ASSERT(map_rsp_expected, map_rsp_valid_i |-> sent_out_valid)
  `FK_ASSERT(start_when_idle, start_i |-> !active_q)
  `FK_ASSERT(old_before_blocks, old_push |-> !rsp_read_ok && issued_q == '0)
  `FK_ASSERT(uop_rsp_expected, uop_rsp_valid_i |-> in_pipe_q != '0)
  `FK_ASSERT_HANDSHAKE(map_handshake, map_valid_o, map_ready_i, map_o)

endmodule
