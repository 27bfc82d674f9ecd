`include "fk_assert.svh"

module fk_pgm_spec
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // one APPEND or COMMIT at a time, lengths read when the command started
    input  logic                          start_i,
    input  logic                          probe_i,
    input  cmd_req_t                      cmd_i,
    input  len_t                          len_i,
    input  len_t                          committed_i,
    input  len_t                          pinned_i,
    input  len_t                          new_len_i,
    input  spec_entry_t [SpecEntries-1:0] spec_i,
    input  logic        [SpecEntries-1:0] spec_valid_i,
    output logic                          done_o,
    output logic                          copy_needed_o,
    output status_e                       status_o,
    output logic                          applied_o,
    output spec_entry_t [SpecEntries-1:0] spec_o,
    output logic        [SpecEntries-1:0] spec_valid_o,

    // block-table map port
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // record pipeline
    output logic     uop_valid_o,
    input  logic     uop_ready_i,
    output uop_t     uop_o,
    input  logic     uop_rsp_valid_i,
    input  uop_rsp_t uop_rsp_i,

    // fence before a copy
    output logic fence_valid_o,
    input  logic fence_busy_i,

    // page copy
    output logic      copy_valid_o,
    input  logic      copy_ready_i,
    output copy_req_t copy_o,
    input  logic      copy_done_valid_i,
    input  logic      copy_done_error_i,

    // pages for new blocks and copies
    input  logic  spare_valid_i,
    input  page_t spare_page_i,
    input  logic  spare_fresh_i,
    output logic  spare_take_o,
    output logic  evict_req_o
);

  typedef logic [BlockW:0] block_count_t;

  typedef enum logic [4:0] {
    P_IDLE,
    P_APPEND_LAST,
    P_APPEND_LAST_READ,
    P_COW_DECIDE,
    P_COW_ALLOC,
    P_COW_COPY,
    P_COW_WAIT,
    P_COW_RELEASE,
    P_APPEND_BLOCK,
    P_APPEND_BLOCK_ALLOC,
    P_APPEND_BLOCK_MAP,
    P_COMMIT_ENTRY,
    P_COMMIT_RELEASE,
    P_COMMIT_REPIN,
    P_FENCE,
    P_FENCE_WAIT,
    P_MAP_REQ,
    P_UOP_REQ,
    P_SPARE,
    P_DONE
  } spec_state_e;

  spec_state_e state_q;
  spec_state_e ret_q;
  cmd_req_t cmd_q;
  logic probe_q;
  status_e status_q;
  len_t len_q;
  len_t committed_q;
  len_t pinned_q;
  len_t new_len_q;
  block_count_t block_q;
  block_count_t block_end_q;
  page_t page_q;
  page_t new_page_q;
  logic rec_shared_q;
  logic uop_ok_q;
  logic map_error_q;
  logic copy_failed_q;
  logic entry_q;
  spec_entry_t [SpecEntries-1:0] spec_q;
  logic [SpecEntries-1:0] spec_valid_q;
  logic cow_pinned_q;
  map_req_t map_q;
  uop_t uop_q;
  logic map_sent_q;
  logic uop_sent_q;
  logic copy_sent_q;

  // kept or rejected speculative entry
  logic entry_kept;
  logic entry_pinned;
  always_comb begin
    len_t block_start;
    len_t entry_start;
    block_start  = len_t'({spec_q[entry_q].block, 4'b0000});
    entry_start  = (committed_q > block_start) ? committed_q : block_start;
    entry_kept   = new_len_q > entry_start;
    entry_pinned = block_count_t'(spec_q[entry_q].block) < blocks_of(pinned_q);
  end

  function automatic uop_t cmd_uop(page_t page, tenant_t tenant);
    uop_t uop;
    uop = '0;
    uop.src = SRC_CMD;
    uop.page = page;
    uop.tenant = tenant;
    return uop;
  endfunction

  function automatic spec_entry_t spec_entry(block_t block, page_t new_page, page_t old_page,
                                             logic old_valid);
    spec_entry_t entry;
    entry.valid = 1'b1;
    entry.block = block;
    entry.new_page = new_page;
    entry.old_page = old_page;
    entry.old_valid = old_valid;
    return entry;
  endfunction

  assign done_o = (state_q == P_DONE);
  assign copy_needed_o = rec_shared_q;
  assign status_o = status_q;
  // a read error or a failed copy ends the command before it has changed anything
  assign applied_o = !map_error_q && !copy_failed_q;
  assign spec_o = spec_q;
  assign spec_valid_o = spec_valid_q;

  assign map_valid_o = (state_q == P_MAP_REQ) && !map_sent_q;
  assign map_o = map_q;
  assign uop_valid_o = (state_q == P_UOP_REQ) && !uop_sent_q;
  assign uop_o = uop_q;
  assign fence_valid_o = (state_q == P_FENCE);
  assign copy_valid_o = (state_q == P_COW_COPY) && !copy_sent_q;
  assign copy_o.src = page_q;
  assign copy_o.dst = new_page_q;
  assign spare_take_o = (state_q == P_SPARE) && spare_valid_i;
  assign evict_req_o = (state_q == P_SPARE) && !spare_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      ret_q <= P_IDLE;
      cmd_q <= '0;
      probe_q <= 1'b0;
      status_q <= ST_OK;
      len_q <= '0;
      committed_q <= '0;
      pinned_q <= '0;
      new_len_q <= '0;
      block_q <= '0;
      block_end_q <= '0;
      page_q <= '0;
      new_page_q <= '0;
      rec_shared_q <= 1'b0;
      uop_ok_q <= 1'b0;
      map_error_q <= 1'b0;
      copy_failed_q <= 1'b0;
      entry_q <= 1'b0;
      spec_q <= '0;
      spec_valid_q <= '0;
      cow_pinned_q <= 1'b0;
      map_q <= '0;
      uop_q <= '0;
      map_sent_q <= 1'b0;
      uop_sent_q <= 1'b0;
      copy_sent_q <= 1'b0;
    end else begin
      unique case (state_q)
        P_IDLE: begin
          if (start_i) begin
            cmd_q <= cmd_i;
            probe_q <= probe_i;
            rec_shared_q <= 1'b0;
            status_q <= ST_OK;
            map_error_q <= 1'b0;
            copy_failed_q <= 1'b0;
            len_q <= len_i;
            committed_q <= committed_i;
            pinned_q <= pinned_i;
            new_len_q <= new_len_i;
            spec_q <= spec_i;
            spec_valid_q <= spec_valid_i;
            block_q <= blocks_of(len_i);
            entry_q <= 1'b1;
            state_q <= (cmd_i.opcode == OP_COMMIT) ? P_COMMIT_ENTRY : P_APPEND_LAST;
          end
        end

        // append: the partly filled last page may need a copy
        P_APPEND_LAST: begin
          block_q <= blocks_of(len_q);
          block_end_q <= blocks_of(new_len_q);
          if (len_q[3:0] == '0 ||
              (spec_valid_q[0] && spec_q[0].block == block_t'(len_q >> 4)) ||
              (spec_valid_q[1] && spec_q[1].block == block_t'(len_q >> 4))) begin
            state_q <= P_APPEND_BLOCK;
          end else begin
            map_q.op <= MAP_READ;
            map_q.seq <= cmd_q.seq;
            map_q.block <= block_t'(len_q >> 4);
            ret_q <= P_APPEND_LAST_READ;
            state_q <= P_MAP_REQ;
          end
        end

        P_APPEND_LAST_READ: begin
          uop_q   <= cmd_uop(page_q, cmd_q.tenant);
          ret_q   <= P_COW_DECIDE;
          state_q <= map_error_q ? P_DONE : P_UOP_REQ;
        end

        // a probe only finds out whether the append copies, so its charge can be reserved
        P_COW_DECIDE: begin
          cow_pinned_q <= (len_q >> 4) < (len_t'(blocks_of(pinned_q)));
          state_q <= probe_q ? P_DONE : rec_shared_q ? P_FENCE : P_APPEND_BLOCK;
        end

        P_COW_ALLOC: begin
          ret_q   <= P_COW_COPY;
          state_q <= P_SPARE;
        end

        P_COW_COPY: begin
          if (copy_ready_i && !copy_sent_q) begin
            copy_sent_q <= 1'b1;
          end
          if (copy_sent_q) begin
            state_q <= P_COW_WAIT;
          end
        end

        P_COW_WAIT: begin
          copy_sent_q <= 1'b0;
          if (copy_done_valid_i) begin
            if (copy_done_error_i) begin
              status_q <= ST_MEM_ERROR;
              copy_failed_q <= 1'b1;
              uop_q <= cmd_uop(new_page_q, cmd_q.tenant);
              uop_q.ref_dec <= 1'b1;
              uop_q.charge_dec <= 1'b1;
              uop_q.pin_dec <= cow_pinned_q;
              ret_q <= P_DONE;
              state_q <= P_UOP_REQ;
            end else begin
              map_q.op <= MAP_WRITE;
              map_q.seq <= cmd_q.seq;
              map_q.block <= block_t'(len_q >> 4);
              map_q.page <= new_page_q;
              ret_q <= P_COW_RELEASE;
              state_q <= P_MAP_REQ;
            end
          end
        end

        P_COW_RELEASE: begin
          // a draft copy keeps the superseded page referenced, only its pin moves
          uop_q <= cmd_uop(page_q, cmd_q.tenant);
          uop_q.ref_dec <= !cmd_q.speculative;
          uop_q.charge_dec <= !cmd_q.speculative;
          uop_q.pin_dec <= cow_pinned_q;
          if (cmd_q.speculative) begin
            spec_q[spec_valid_q[0]] <= spec_entry(block_t'(len_q >> 4), new_page_q, page_q, 1'b1);
            spec_valid_q[spec_valid_q[0]] <= 1'b1;
          end
          ret_q   <= P_APPEND_BLOCK;
          state_q <= (cmd_q.speculative && !cow_pinned_q) ? P_APPEND_BLOCK : P_UOP_REQ;
        end

        // new blocks
        P_APPEND_BLOCK: begin
          if (probe_q || block_q >= block_end_q) begin
            state_q <= P_DONE;
          end else begin
            ret_q   <= P_APPEND_BLOCK_ALLOC;
            state_q <= P_SPARE;
          end
        end

        P_APPEND_BLOCK_ALLOC: begin
          map_q.op <= MAP_WRITE;
          map_q.seq <= cmd_q.seq;
          map_q.block <= block_t'(block_q);
          map_q.page <= new_page_q;
          ret_q <= P_APPEND_BLOCK_MAP;
          state_q <= P_MAP_REQ;
        end

        P_APPEND_BLOCK_MAP: begin
          // entries stay in block order, the lower one in slot zero
          if (cmd_q.speculative) begin
            spec_valid_q[spec_valid_q[0]] <= 1'b1;
            spec_q[spec_valid_q[0]] <= spec_entry(block_t'(block_q), new_page_q, '0, 1'b0);
          end
          block_q <= block_q + block_count_t'(1);
          state_q <= P_APPEND_BLOCK;
        end

        // commit: the later entry first
        P_COMMIT_ENTRY: begin
          if (!spec_valid_q[entry_q]) begin
            if (entry_q) begin
              entry_q <= 1'b0;
            end else begin
              state_q <= P_DONE;
            end
          end else if (entry_kept) begin
            uop_q <= cmd_uop(spec_q[entry_q].old_page, cmd_q.tenant);
            uop_q.ref_dec <= 1'b1;
            uop_q.charge_dec <= 1'b1;
            spec_valid_q[entry_q] <= 1'b0;
            ret_q <= P_COMMIT_ENTRY;
            state_q <= spec_q[entry_q].old_valid ? P_UOP_REQ : P_COMMIT_ENTRY;
          end else if (spec_q[entry_q].old_valid) begin
            // the superseded page is mapped back before the draft page is released
            map_q.op <= MAP_WRITE;
            map_q.seq <= cmd_q.seq;
            map_q.block <= spec_q[entry_q].block;
            map_q.page <= spec_q[entry_q].old_page;
            ret_q <= P_COMMIT_RELEASE;
            state_q <= P_MAP_REQ;
          end else begin
            uop_q <= cmd_uop(spec_q[entry_q].new_page, cmd_q.tenant);
            uop_q.ref_dec <= 1'b1;
            uop_q.charge_dec <= 1'b1;
            spec_valid_q[entry_q] <= 1'b0;
            ret_q <= P_COMMIT_ENTRY;
            state_q <= P_UOP_REQ;
          end
        end

        P_COMMIT_RELEASE: begin
          uop_q <= cmd_uop(spec_q[entry_q].new_page, cmd_q.tenant);
          uop_q.ref_dec <= 1'b1;
          uop_q.charge_dec <= 1'b1;
          uop_q.pin_dec <= entry_pinned;
          ret_q <= P_COMMIT_REPIN;
          state_q <= P_UOP_REQ;
        end

        P_COMMIT_REPIN: begin
          uop_q <= cmd_uop(spec_q[entry_q].old_page, cmd_q.tenant);
          uop_q.pin_inc <= 1'b1;
          spec_valid_q[entry_q] <= 1'b0;
          ret_q <= P_COMMIT_ENTRY;
          state_q <= entry_pinned ? P_UOP_REQ : P_COMMIT_ENTRY;
        end

        // fence: no job slot and no write outstanding on the sequence
        P_FENCE: begin
          state_q <= P_FENCE_WAIT;
        end

        P_FENCE_WAIT: begin
          state_q <= fence_busy_i ? P_FENCE : P_COW_ALLOC;
        end

        // a write whose line could not be read is sent again, so no mapping is lost
        P_MAP_REQ: begin
          if (map_ready_i && !map_sent_q) begin
            map_sent_q <= 1'b1;
          end
          if (map_sent_q && map_rsp_valid_i) begin
            map_sent_q <= 1'b0;
            if (map_rsp_i.error) begin
              status_q <= ST_MEM_ERROR;
            end
            if (map_q.op == MAP_READ) begin
              page_q <= map_rsp_i.page;
              map_error_q <= map_rsp_i.error;
              state_q <= ret_q;
            end else if (!map_rsp_i.error) begin
              state_q <= ret_q;
            end
          end
        end

        P_UOP_REQ: begin
          if (uop_ready_i && !uop_sent_q) begin
            uop_sent_q <= 1'b1;
          end
          if (uop_sent_q && uop_rsp_valid_i) begin
            uop_sent_q <= 1'b0;
            rec_shared_q <= uop_rsp_i.rec.refs > RefW'(1) ||
                (uop_rsp_i.rec.tree && uop_rsp_i.rec.filled);
            uop_ok_q <= uop_rsp_i.ok;
            state_q <= ret_q;
          end
        end

        // take a page, which the start check has left in the pool or on the LRU list
        P_SPARE: begin
          if (spare_valid_i) begin
            new_page_q <= spare_page_i;
            uop_q <= cmd_uop(spare_page_i, cmd_q.tenant);
            uop_q.alloc <= 1'b1;
            uop_q.fresh <= spare_fresh_i;
            uop_q.ref_inc <= 1'b1;
            uop_q.charge_inc <= 1'b1;
            uop_q.pin_inc <= (ret_q == P_COW_COPY) && cow_pinned_q;
            state_q <= P_UOP_REQ;
          end
        end

        P_DONE: begin
          state_q <= P_IDLE;
        end

        default: state_q <= P_IDLE;
      endcase
    end
  end

  logic rsp_fields_unused;
  assign rsp_fields_unused = ^{Build, uop_rsp_i.src, uop_rsp_i.lookup, uop_rsp_i.page,
                               uop_rsp_i.charge_full, uop_rsp_i.new_pair, uop_rsp_i.rec.pins,
                               uop_rsp_i.rec.children, uop_rsp_i.rec.owner, uop_rsp_i.rec.gen,
                               uop_rsp_i.rec.loc, uop_ok_q, cmd_q.id, cmd_q.seq_dst,
                               cmd_q.count, cmd_q.address, cmd_q.opcode};

  `FK_ASSERT(start_when_idle, start_i |-> state_q == P_IDLE)
  `FK_ASSERT(probe_changes_nothing, probe_q |-> !map_valid_o || map_o.op == MAP_READ)
  `FK_ASSERT(
      probe_reads_only,
      probe_q && uop_valid_o |-> uop_o.src == SRC_CMD && !uop_o.alloc && !uop_o.ref_inc && !uop_o.ref_dec && !uop_o.pin_inc && !uop_o.pin_dec)
  `FK_ASSERT(copy_done_expected,
             copy_done_valid_i |-> state_q == P_COW_WAIT || state_q == P_COW_COPY)
  `FK_ASSERT(allocation_applied,
             state_q == P_UOP_REQ && uop_sent_q && uop_rsp_valid_i && uop_q.alloc |-> uop_rsp_i.ok)
  `FK_ASSERT(spec_record_room,
             state_q == P_APPEND_BLOCK_MAP && cmd_q.speculative |-> !spec_valid_q[1])

endmodule
