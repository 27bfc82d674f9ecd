`include "fk_assert.svh"

module fk_pgm_cmd_cpl
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter  int unsigned PostDepth   = 4096,
    localparam int unsigned WriteCountW = 8,
    localparam int unsigned PostTicketW = $clog2(PostDepth + 64) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a finished command, waiting for the WRITEs issued up to its finish
    input logic                   finish_i,
    input cmd_id_t                finish_id_i,
    input status_e                finish_status_i,
    input logic [WriteCountW-1:0] write_issued_i,

    // an ended lookup, waiting for its last POST, with its sequence held while a release follows
    input logic                       lookup_i,
    input lookup_rsp_t                lookup_rsp_i,
    input logic                       lookup_hold_i,
    input logic     [PostTicketW-1:0] ticket_i,
    input logic                       wait_i,

    // a parked PREFIX that teardown ends
    input logic    abort_i,
    input cmd_id_t abort_id_i,

    output logic space_o,
    output logic space_two_o,

    // acknowledged WRITEs and POSTs
    input logic [WriteCountW-1:0] map_write_acked_i,
    input logic [PostTicketW-1:0] post_acked_i,

    output logic     cpl_valid_o,
    output cmd_rsp_t cpl_o
);

  localparam int unsigned CplSlots = 4;
  localparam int unsigned CplIdxW = $clog2(CplSlots);

  typedef logic [WriteCountW-1:0] write_count_t;
  typedef logic [PostTicketW-1:0] post_ticket_t;

  typedef struct packed {
    cmd_rsp_t rsp;
    logic post;
    post_ticket_t ticket;
  } cpl_hold_t;

  // completions held for their block-table writes, oldest in slot zero
  cpl_hold_t [CplSlots-1:0] slot_q;
  logic [CplSlots-1:0] valid_q;
  logic [CplSlots-1:0] wait_q;
  write_count_t write_acked_q;
  cpl_hold_t entry;
  logic [CplSlots-1:0] reached;
  logic [CplSlots-1:0] ready;
  logic pop;
  logic [CplIdxW-1:0] pop_index;
  logic [CplIdxW:0] count;
  logic [CplIdxW-1:0] tail;
  cpl_hold_t [CplSlots:0] from;
  logic [CplSlots:0] from_valid;
  logic [CplSlots:0] from_wait;

  // A command's completion waits for every WRITE issued up to its finish, and a PREFIX's for the
  // last POST of its lookup. Both counts pass a number only once every earlier one is
  // acknowledged, so a completion never waits for a write issued after it.
  function automatic logic count_reached(write_count_t acked, write_count_t ticket);
    write_count_t distance;
    distance = acked - ticket;
    return !distance[WriteCountW-1];
  endfunction

  function automatic logic post_reached(post_ticket_t acked, post_ticket_t ticket);
    post_ticket_t distance;
    distance = acked - ticket;
    return !distance[PostTicketW-1];
  endfunction

  logic push;
  logic push_wait;

  // one source a cycle: a lookup end, or else a command's finish or an abort
  always_comb begin
    push = finish_i || lookup_i || abort_i;
    push_wait = 1'b1;
    entry.rsp = '0;
    entry.rsp.id = finish_id_i;
    entry.rsp.status = finish_status_i;
    entry.rsp.anchor = '1;
    entry.post = lookup_i;
    entry.ticket = PostTicketW'(write_issued_i);
    if (lookup_i) begin
      entry.rsp.id = lookup_rsp_i.cmd;
      entry.rsp.status = lookup_rsp_i.status;
      entry.rsp.hits = 16'(lookup_rsp_i.hits);
      entry.rsp.anchor = lookup_rsp_i.anchor;
      entry.rsp.seq_hold = lookup_hold_i;
    end
    if (lookup_i) begin
      entry.ticket = ticket_i;
      push_wait = wait_i;
    end
    if (abort_i) begin
      entry.rsp.id = abort_id_i;
      entry.rsp.status = ST_ABORTED;
    end
  end

  // the oldest completion whose writes are acknowledged leaves
  always_comb begin
    pop = 1'b0;
    pop_index = '0;
    count = '0;
    for (int i = CplSlots - 1; i >= 0; i--) begin
      reached[i] = slot_q[i].post ? post_reached(post_acked_i, slot_q[i].ticket) :
          count_reached(write_acked_q, write_count_t'(slot_q[i].ticket));
      ready[i] = valid_q[i] && (!wait_q[i] || reached[i]);
      if (ready[i]) begin
        pop = 1'b1;
        pop_index = CplIdxW'(i);
      end
      if (valid_q[i]) begin
        count = count + 1'b1;
      end
    end
    tail = CplIdxW'(count - (CplIdxW + 1)'(pop));
    space_o = !valid_q[CplSlots-1];
    space_two_o = !valid_q[CplSlots-2];
  end

  // slots above the one that leaves move down, an empty slot past the top
  assign from = {cpl_hold_t'('0), slot_q};
  assign from_valid = {1'b0, valid_q};
  assign from_wait = {1'b0, wait_q & ~reached};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      valid_q <= '0;
      wait_q <= '0;
      write_acked_q <= '0;
    end else begin
      // registered, so no input reaches cpl_o in one cycle
      write_acked_q <= map_write_acked_i;
      for (int i = 0; i < CplSlots; i++) begin
        if (pop && i >= 32'(pop_index)) begin
          slot_q[i]  <= from[i+1];
          valid_q[i] <= from_valid[i+1];
          wait_q[i]  <= from_wait[i+1];
        end else begin
          wait_q[i] <= from_wait[i];
        end
      end
      if (push) begin
        slot_q[tail]  <= entry;
        valid_q[tail] <= 1'b1;
        wait_q[tail]  <= push_wait;
      end
    end
  end

  assign cpl_valid_o = pop;
  assign cpl_o = slot_q[pop_index].rsp;

  logic lookup_fields_unused;
  assign lookup_fields_unused = ^{lookup_rsp_i.lookup, lookup_rsp_i.mapped};

  `FK_ASSERT(cpl_no_overflow, push |-> !valid_q[CplSlots-1] || pop)
  `FK_ASSERT(cpl_one_source, $onehot0({finish_i, lookup_i, abort_i}))
  `FK_ASSERT(cpl_slots_packed, (valid_q & (valid_q + 1'b1)) == '0)

endmodule
