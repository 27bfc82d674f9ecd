`include "fk_assert.svh"

module fk_pgm_units
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter int unsigned NumPages = 1024,
    parameter int unsigned ReserveDepth = 32,
    // slots that keep a staged page, the lowest first; a lookup in another slot finds none
    parameter int unsigned StageSlots = NumLookups,
    localparam int unsigned ReserveCountW = $clog2(ReserveDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input rec_turn_t turn_i,

    // settings, a cycle late
    input logic [4:0]  reserve_target_i,
    input page_count_t low_watermark_i,
    input page_count_t high_watermark_i,
    input page_count_t free_pages_i,

    // node steps, in the cycles that the schedule leaves them
    input  logic      step_valid_i,
    input  step_req_t step_i,
    output logic      step_page_valid_o,

    // command and release operations
    input  logic cmd_uop_valid_i,
    output logic cmd_uop_ready_o,
    input  uop_t cmd_uop_i,
    input  logic rel_uop_valid_i,
    output logic rel_uop_ready_o,
    input  uop_t rel_uop_i,

    // filled bits
    input  logic       fill_valid_i,
    output logic       fill_pop_o,
    input  fill_done_t fill_i,

    // LRU list
    input logic     lru_rsp_valid_i,
    input lru_rsp_t lru_rsp_i,
    input logic     lru_empty_i,

    // write stage of the record pipeline
    input logic    pipe_free_push_i,
    input page_t   pipe_free_page_i,
    input logic    evict_done_i,
    input logic    child_push_i,
    input logic    child_inc_i,
    input page_t   child_page_i,
    input lookup_t child_lookup_i,

    // free pages of fk_pgm_alloc
    input  logic                     reserve_valid_i,
    input  page_t                    reserve_page_i,
    input  logic                     reserve_fresh_i,
    input  logic [ReserveCountW-1:0] reserve_count_i,
    input  page_count_t              source_count_i,
    output logic                     reserve_pop_o,
    output logic                     free_push_o,

    // spare page of the command engine
    input  logic  spare_take_i,
    output logic  spare_valid_o,
    output page_t spare_page_o,
    output logic  spare_fresh_o,

    // operation into the record pipeline, and the turn of its write stage
    output logic        uop_valid_o,
    output uop_t        uop_o,
    output rec_turn_t   turn_write_o,
    output page_count_t free_total_o,
    output logic        refill_busy_o
);

  // the refill of a unit is decided at its pop and lands at its eviction's write
  localparam int unsigned RefillLat = RecEvictAfterPop + 3;

  typedef struct packed {
    logic valid;
    rec_unit_e unit;
    lookup_t slot;
    logic evict;
    logic take_free;
  } refill_t;

  // staged page of every slot, and the spare page of commands
  logic [NumLookups-1:0] stage_valid_q;
  page_t [NumLookups-1:0] stage_page_q;
  logic [NumLookups-1:0] stage_fresh_q;
  logic spare_valid_q;
  page_t spare_page_q;
  logic spare_fresh_q;
  logic spare_pending_q;

  // child-count increment of each slot's insert, one a period
  logic [NumLookups-1:0] slot_inc_valid_q;
  page_t [NumLookups-1:0] slot_inc_page_q;

  // popped page, held for its evict operation
  logic popped_valid_q;
  page_t popped_page_q;

  // parent decrement of a release's removal
  logic rel_dec_valid_q;
  page_t rel_dec_page_q;

  logic evict_mode_q;

  refill_t [RefillLat-1:0] refill_q;
  refill_t refill_new;
  refill_t refill_evict;
  refill_t refill_land;
  rec_turn_t [2:0] turn_line_q;
  rec_turn_t turn_write;

  page_count_t free_total;
  page_count_t free_claimed;
  page_count_t back_pending;
  logic free_left;
  logic free_low;

  logic issue_pop;
  logic issue_evict;
  logic issue_slot_inc;
  logic issue_evict_dec;
  logic evict_parent_push;
  logic issue_fill;
  logic issue_cmd;
  logic issue_rel;
  logic issue_rel_dec;
  logic rel_parent_push;
  logic rel_merge;
  logic evict_ready;
  logic refill_captured;
  logic refill_from_free;
  page_t refill_page;
  logic refill_fresh;

  logic evict_busy;

  logic uop_valid;
  uop_t uop;
  logic uop_valid_q;
  uop_t uop_q;

  assign refill_evict = refill_q[RecEvictAfterPop-1];
  assign refill_land = refill_q[RefillLat-1];
  assign turn_write = turn_line_q[2];

  // Free pages outside the stages and the spare, less those that refills in flight will take.
  // Below the lookup reserve a refill evicts, and it takes a free page only when the LRU list
  // is empty.
  always_comb begin
    free_claimed = '0;
    back_pending = '0;
    for (int i = 0; i < RefillLat; i++) begin
      free_claimed = free_claimed + page_count_t'(refill_q[i].valid && refill_q[i].take_free);
      back_pending = back_pending + page_count_t'(refill_q[i].valid &&
                                                  refill_q[i].unit == UNIT_BACK);
    end
    free_total = source_count_i + page_count_t'(reserve_count_i);
    free_left = free_total > free_claimed;
    free_low = free_total <= free_claimed + page_count_t'(reserve_target_i);
  end

  // decision at the pop of a unit
  always_comb begin
    logic need;
    refill_new = '0;
    refill_new.unit = turn_i.unit;
    refill_new.slot = turn_i.slot;
    unique case (turn_i.unit)
      UNIT_SLOT: need = (32'(turn_i.slot) < StageSlots) && !stage_valid_q[turn_i.slot];
      // Background eviction keeps LOOKUP_RESERVE pages FREE, and between the watermarks stops
      // at the high one. Both count the evictions in flight.
      UNIT_BACK:
      need = (evict_mode_q && (free_pages_i + back_pending < high_watermark_i)) ||
          (free_pages_i + back_pending < page_count_t'(reserve_target_i));
      UNIT_CMD:  need = !spare_valid_q && !spare_pending_q;
      default:   need = 1'b0;
    endcase
    if (turn_i.kind == TURN_POP && need) begin
      refill_new.evict = !lru_empty_i && (free_low || turn_i.unit == UNIT_BACK);
      refill_new.take_free = !refill_new.evict && turn_i.unit != UNIT_BACK && free_left;
      refill_new.valid = refill_new.evict || refill_new.take_free;
    end
  end

  assign evict_ready = refill_evict.valid && refill_evict.evict && popped_valid_q;

  // an eviction's parent decrement, taken from its write stage
  assign evict_parent_push = child_push_i && !child_inc_i && turn_write.kind == TURN_EVICT;

  // issue in the turn of each class; a step takes the cycles of the lookup schedule
  always_comb begin
    issue_pop = 1'b0;
    issue_evict = 1'b0;
    issue_slot_inc = 1'b0;
    issue_evict_dec = 1'b0;
    issue_fill = 1'b0;
    issue_cmd = 1'b0;
    issue_rel = 1'b0;
    issue_rel_dec = 1'b0;
    if (!step_valid_i) begin
      unique case (turn_i.kind)
        TURN_POP: issue_pop = refill_new.valid && refill_new.evict;
        TURN_EVICT: issue_evict = evict_ready;
        TURN_SLOT_INC: issue_slot_inc = slot_inc_valid_q[turn_i.slot];
        TURN_SLOT_DEC, TURN_BACK_CHILD, TURN_CMD_CHILD: issue_evict_dec = evict_parent_push;
        TURN_FILL: issue_fill = fill_valid_i;
        TURN_CMD_OP: issue_cmd = cmd_uop_valid_i;
        TURN_REL_OP: issue_rel = rel_uop_valid_i;
        TURN_REL_CHILD: issue_rel_dec = rel_dec_valid_q;
        default: ;
      endcase
    end
  end

  // A release's parent is most often the next block that the walk releases, one group later.
  // Its decrement then goes with that release, so the parent's last release sees its child
  // gone and removes it too.
  assign rel_parent_push = child_push_i && !child_inc_i && turn_write.kind == TURN_REL_OP;
  assign rel_merge = issue_rel && rel_parent_push && child_page_i == rel_uop_i.page;

  assign fill_pop_o = issue_fill;
  assign cmd_uop_ready_o = issue_cmd;
  assign rel_uop_ready_o = issue_rel;

  // a miss takes its own slot's staged page
  assign step_page_valid_o = stage_valid_q[step_i.lookup];

  always_comb begin
    uop_valid = 1'b0;
    uop = '0;
    if (step_valid_i) begin
      uop.src = SRC_STEP;
      uop.lookup = step_i.lookup;
      uop.tenant = step_i.tenant;
      uop.gen = step_i.gen;
      uop.seq = step_i.seq;
      uop.block = step_i.block;
      unique case (step_i.op)
        STEP_ACQUIRE: begin
          uop_valid = 1'b1;
          uop.page = step_i.page;
          uop.acquire = 1'b1;
          uop.ref_inc = 1'b1;
          uop.charge_inc = 1'b1;
        end
        STEP_ALLOC: begin
          uop_valid = step_page_valid_o;
          uop.page = stage_page_q[step_i.lookup];
          uop.alloc = 1'b1;
          uop.fresh = stage_fresh_q[step_i.lookup];
          uop.ref_inc = 1'b1;
          uop.charge_inc = 1'b1;
        end
        default: begin
          uop_valid = 1'b1;
          uop.page = step_i.page;
          uop.insert = 1'b1;
          uop.loc = step_i.loc;
          uop.has_parent = step_i.has_parent;
          uop.parent = step_i.parent;
        end
      endcase
    end else if (issue_pop) begin
      uop_valid = 1'b1;
      uop.pop = 1'b1;
    end else if (issue_evict) begin
      uop_valid = 1'b1;
      uop.page = popped_page_q;
      uop.evict = 1'b1;
    end else if (issue_slot_inc) begin
      uop_valid = 1'b1;
      uop.page = slot_inc_page_q[turn_i.slot];
      uop.child_inc = 1'b1;
    end else if (issue_evict_dec) begin
      uop_valid = 1'b1;
      uop.page = child_page_i;
      uop.child_dec = 1'b1;
    end else if (issue_rel_dec) begin
      uop_valid = 1'b1;
      uop.page = rel_dec_page_q;
      uop.child_dec = 1'b1;
    end else if (issue_fill) begin
      uop_valid = !fill_i.error;
      uop.page = fill_i.page;
      uop.set_filled = 1'b1;
    end else if (issue_cmd) begin
      uop_valid = 1'b1;
      uop = cmd_uop_i;
    end else if (issue_rel) begin
      uop_valid = 1'b1;
      uop = rel_uop_i;
      uop.child_dec = rel_merge;
    end
  end

  // The operation is registered before the RAMs, so no path runs from the step port or the
  // command engines to a macro pin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_valid_q <= 1'b0;
      uop_q <= '0;
      turn_line_q <= '0;
      refill_q <= '0;
    end else begin
      uop_valid_q <= uop_valid;
      if (uop_valid) begin
        uop_q <= uop;
      end
      turn_line_q <= {turn_line_q[1:0], turn_i};
      refill_q <= {refill_q[RefillLat-2:0], refill_new};
    end
  end

  // the page of a refill: the evicted page, or a free page when no eviction ran
  assign refill_captured = refill_land.valid && refill_land.evict &&
      refill_land.unit != UNIT_BACK && evict_done_i && pipe_free_push_i;
  assign refill_from_free = refill_land.valid && refill_land.unit != UNIT_BACK &&
      !refill_captured && reserve_valid_i;
  assign reserve_pop_o = refill_from_free;
  assign refill_page = refill_captured ? pipe_free_page_i : reserve_page_i;
  assign refill_fresh = !refill_captured && reserve_fresh_i;
  assign free_push_o = pipe_free_push_i && !refill_captured;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_page_q <= '0;
      stage_fresh_q <= '0;
      spare_valid_q <= 1'b0;
      spare_page_q <= '0;
      spare_fresh_q <= 1'b0;
      spare_pending_q <= 1'b0;
      slot_inc_valid_q <= '0;
      slot_inc_page_q <= '0;
      popped_valid_q <= 1'b0;
      popped_page_q <= '0;
      rel_dec_valid_q <= 1'b0;
      rel_dec_page_q <= '0;
      evict_mode_q <= 1'b0;
    end else begin
      // stages
      if (step_valid_i && step_i.op == STEP_ALLOC) begin
        stage_valid_q[step_i.lookup] <= 1'b0;
      end
      if (refill_land.valid && refill_land.unit == UNIT_SLOT &&
          (refill_captured || refill_from_free)) begin
        stage_valid_q[refill_land.slot] <= 1'b1;
        stage_page_q[refill_land.slot] <= refill_page;
        stage_fresh_q[refill_land.slot] <= refill_fresh;
      end

      // spare
      if (turn_i.kind == TURN_POP && turn_i.unit == UNIT_CMD && refill_new.valid) begin
        spare_pending_q <= 1'b1;
      end else if (refill_land.valid && refill_land.unit == UNIT_CMD) begin
        spare_pending_q <= 1'b0;
      end
      if (refill_land.valid && refill_land.unit == UNIT_CMD &&
          (refill_captured || refill_from_free)) begin
        spare_valid_q <= 1'b1;
        spare_page_q <= refill_page;
        spare_fresh_q <= refill_fresh;
      end else if (spare_take_i) begin
        spare_valid_q <= 1'b0;
      end

      // child counts; a new decrement lands after the one taken in the same cycle
      if (issue_slot_inc) begin
        slot_inc_valid_q[turn_i.slot] <= 1'b0;
      end
      if (child_push_i && child_inc_i) begin
        slot_inc_valid_q[child_lookup_i] <= 1'b1;
        slot_inc_page_q[child_lookup_i] <= child_page_i;
      end
      popped_valid_q <= lru_rsp_valid_i && !lru_rsp_i.empty;
      if (lru_rsp_valid_i) begin
        popped_page_q <= lru_rsp_i.page;
      end
      if (issue_rel_dec) begin
        rel_dec_valid_q <= 1'b0;
      end
      if (rel_parent_push && !rel_merge) begin
        rel_dec_valid_q <= 1'b1;
        rel_dec_page_q <= child_page_i;
      end

      // background eviction between the watermarks
      if (free_pages_i < low_watermark_i) begin
        evict_mode_q <= 1'b1;
      end else if (free_pages_i >= high_watermark_i) begin
        evict_mode_q <= 1'b0;
      end
    end
  end

  always_comb begin
    refill_busy_o = 1'b0;
    evict_busy = 1'b0;
    for (int i = 0; i < RefillLat; i++) begin
      refill_busy_o = refill_busy_o || refill_q[i].valid;
      evict_busy = evict_busy || (refill_q[i].valid && refill_q[i].evict);
    end
  end

  assign uop_valid_o = uop_valid_q;
  assign uop_o = uop_q;
  assign turn_write_o = turn_write;
  assign free_total_o = free_total;
  assign spare_valid_o = spare_valid_q;
  assign spare_page_o = spare_page_q;
  assign spare_fresh_o = spare_fresh_q;

  // fields of the refill line that only some stages read
  logic refill_unused;
  assign refill_unused = ^{NumPages, refill_evict, refill_land.take_free};

  // Reserved schedule: a step arrives only in a cycle that no class owns, every other operation
  // issues only in its own class's turn, and an idle turn stays idle.
  `FK_ASSERT(step_in_free_cycle, step_valid_i |-> turn_i.kind == TURN_IDLE)
  `FK_ASSERT(pop_in_own_turn, issue_pop |-> turn_i.kind == TURN_POP)
  `FK_ASSERT(evict_in_own_turn, issue_evict |-> turn_i.kind == TURN_EVICT)
  `FK_ASSERT(slot_child_in_own_turn, issue_slot_inc |-> turn_i.kind == TURN_SLOT_INC)
  `FK_ASSERT(evict_dec_in_own_turn, issue_evict_dec |-> turn_i.kind == TURN_SLOT_DEC ||
                                    turn_i.kind == TURN_BACK_CHILD || turn_i.kind == TURN_CMD_CHILD)
  `FK_ASSERT(fill_in_own_turn, issue_fill |-> turn_i.kind == TURN_FILL)
  `FK_ASSERT(cmd_in_own_turn, issue_cmd |-> turn_i.kind == TURN_CMD_OP)
  `FK_ASSERT(rel_in_own_turn, (issue_rel |-> turn_i.kind == TURN_REL_OP) and
                              (issue_rel_dec |-> turn_i.kind == TURN_REL_CHILD))
  `FK_ASSERT(idle_turn_idle, turn_i.kind == TURN_IDLE && !step_valid_i |-> !uop_valid)
  `FK_ASSERT(release_uop_source, rel_uop_valid_i |-> rel_uop_i.src == SRC_REL)
  `FK_ASSERT_INIT(stage_slots_fit, StageSlots >= 1 && StageSlots <= NumLookups)

  // every pop gets its evict operation, and a refill lands at the write of its own eviction
  `FK_ASSERT(evict_answer_expected, refill_evict.valid && refill_evict.evict |->
                                    turn_i.kind == TURN_EVICT && popped_valid_q && !step_valid_i)
  // a pop commits its page, because no step can acquire it between the pop and its eviction
  `FK_ASSERT(no_step_while_popped, evict_busy |-> !step_valid_i)
  `FK_ASSERT(pop_answer_at_its_time, lru_rsp_valid_i |-> refill_q[RecEvictAfterPop-2].valid &&
                                     refill_q[RecEvictAfterPop-2].evict)
  `FK_ASSERT(refill_lands_at_evict_write,
             refill_land.valid && refill_land.evict |-> turn_write.kind == TURN_EVICT)
  `FK_ASSERT(stage_not_overwritten, refill_land.valid && refill_land.unit == UNIT_SLOT |->
                                    !stage_valid_q[refill_land.slot])
  `FK_ASSERT(stage_refill_not_at_step, refill_land.valid && refill_land.unit == UNIT_SLOT |->
                                       !(step_valid_i && step_i.lookup == refill_land.slot))
  `FK_ASSERT(spare_not_overwritten,
             refill_land.valid && refill_land.unit == UNIT_CMD |-> !spare_valid_q)

  // Every decrement is taken in its own turn before the next one of its class comes. Only an
  // eviction or a release's removal decrements a parent, because a child-count decrement never
  // removes a node and a command's last release lists an unfilled node instead.
  `FK_ASSERT(slot_inc_not_overwritten, child_push_i && child_inc_i |->
                                       !slot_inc_valid_q[child_lookup_i] ||
                                       (issue_slot_inc && turn_i.slot == child_lookup_i))
  `FK_ASSERT(evict_dec_taken, evict_parent_push |-> issue_evict_dec)
  `FK_ASSERT(rel_dec_not_overwritten, rel_parent_push && !rel_merge |-> !rel_dec_valid_q)
  `FK_ASSERT(rel_dec_before_next_release, issue_rel |-> !rel_dec_valid_q)
  `FK_ASSERT(parent_dec_source, child_push_i && !child_inc_i |->
                                turn_write.kind == TURN_EVICT || turn_write.kind == TURN_REL_OP)

endmodule
