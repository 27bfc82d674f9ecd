`include "fk_assert.svh"

module fk_pgm_sched
  import fk_pkg::*;
  import fk_pgm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input frame_t frame_i,

    // owner of the record pipeline's issue cycle and of the node-command cycle in progress
    output rec_turn_t  turn_o,
    output node_turn_t node_turn_o
);

  localparam int unsigned GroupW = $clog2(RecUnits + 2);
  localparam int unsigned ReleaseW = $clog2(RecReleases + 1);
  localparam int unsigned FillW = $clog2(RecFillEvery);

  typedef logic [GroupW-1:0] group_t;

  period_t cycle;
  period_t cycle_next;

  rec_turn_t turn_q;
  rec_turn_t turn_next;
  node_turn_t node_turn_q;
  node_turn_t node_turn_next;

  // place in the release groups, counted from their first cycle
  logic [1:0] release_phase_q;
  logic [1:0] release_phase_next;
  logic [ReleaseW-1:0] release_index_q;
  logic [ReleaseW-1:0] release_index_next;

  always_comb begin
    release_phase_next = release_phase_q + 2'd1;
    release_index_next = release_index_q;
    if (32'(cycle_next) == RecReleaseFirst) begin
      release_phase_next = '0;
      release_index_next = '0;
    end else if (32'(release_phase_q) == RecReleaseGroup - 1) begin
      release_phase_next = '0;
      release_index_next = release_index_q + ReleaseW'(1);
    end
  end

  // period cycle of this cycle and of the next one
  assign cycle = frame_i.period - frame_i.down;
  assign cycle_next = (frame_i.down == period_t'(1)) ? '0 : cycle + period_t'(1);

  function automatic rec_unit_e unit_of(group_t group);
    if (32'(group) < NumLookups) begin
      return UNIT_SLOT;
    end else if (32'(group) < NumLookups + RecBackUnits) begin
      return UNIT_BACK;
    end
    return UNIT_CMD;
  endfunction

  function automatic rec_turn_e op_of(rec_unit_e unit);
    unique case (unit)
      UNIT_SLOT: return TURN_SLOT_INC;
      UNIT_BACK: return TURN_FILL;
      default:   return TURN_CMD_OP;
    endcase
  endfunction

  function automatic rec_turn_e dec_of(rec_unit_e unit);
    unique case (unit)
      UNIT_SLOT: return TURN_SLOT_DEC;
      UNIT_BACK: return TURN_BACK_CHILD;
      default:   return TURN_CMD_CHILD;
    endcase
  endfunction

  // record turn of a period cycle; a phase that no unit holds goes to commands
  always_comb begin
    logic [PeriodW-1:0] unit_offset;
    logic [FillW-1:0] command_offset;
    group_t group;
    logic [1:0] phase;
    group_t owner;

    unit_offset = cycle_next - period_t'(RecFirst);
    command_offset = FillW'(cycle_next - period_t'(RecCmdFirst));
    group = group_t'(unit_offset >> 2);
    phase = unit_offset[1:0];
    owner = group;

    turn_next.kind = TURN_IDLE;
    turn_next.unit = UNIT_CMD;
    turn_next.slot = '0;

    if (32'(cycle_next) < RecFirst) begin
      turn_next.kind = TURN_IDLE;
    end else if (32'(cycle_next) < RecReleaseFirst) begin
      turn_next.kind = TURN_CMD_OP;
      unique case (phase)
        2'd0: begin
          owner = group - group_t'(2);
          if (32'(group) >= 2) begin
            turn_next.kind = TURN_EVICT;
          end
        end
        2'd1: begin
          if (32'(group) < RecUnits) begin
            turn_next.kind = op_of(unit_of(group));
          end
        end
        2'd2: begin
          if (32'(group) < RecUnits) begin
            turn_next.kind = TURN_POP;
          end
        end
        default: begin
          owner = group - group_t'(2);
          if (32'(group) >= 2) begin
            turn_next.kind = dec_of(unit_of(owner));
          end
        end
      endcase
      turn_next.unit = unit_of(owner);
      turn_next.slot = lookup_t'(owner);
    end else if (32'(cycle_next) < RecCmdFirst) begin
      turn_next.kind = TURN_CMD_OP;
      if (release_phase_next == 2'd0 && 32'(release_index_next) < RecReleases) begin
        turn_next.kind = TURN_REL_OP;
        turn_next.unit = UNIT_REL;
      end else if (release_phase_next == 2'd1 && release_index_next != '0) begin
        turn_next.kind = TURN_REL_CHILD;
        turn_next.unit = UNIT_REL;
      end
    end else if (32'(cycle_next) + RecStepLead < 32'(frame_i.period)) begin
      turn_next.kind = TURN_CMD_OP;
      if (command_offset == '1) begin
        turn_next.kind = TURN_FILL;
        turn_next.unit = UNIT_BACK;
      end
    end
  end

  // node-command turn, in the cycles that fk_rtree takes node commands
  always_comb begin
    logic [PeriodW-1:0] node_offset;

    node_offset = cycle_next - period_t'(NodeCmdFirst);
    node_turn_next.owner = NODE_CLASS_NONE;
    node_turn_next.slot = lookup_t'(node_offset >> 1);
    if (node_cycle(frame_i.period, cycle_next)) begin
      if (32'(node_offset) < 2 * NumLookups) begin
        node_turn_next.owner = NODE_CLASS_SLOT;
      end else if (32'(node_offset) < 2 * (NumLookups + NodeUnitCmds)) begin
        node_turn_next.owner = NODE_CLASS_UNIT;
      end else if (32'(node_offset) < 2 * NodeCmds) begin
        node_turn_next.owner = NODE_CLASS_REL;
      end else begin
        node_turn_next.owner = NODE_CLASS_UNIT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '{kind: TURN_IDLE, unit: UNIT_CMD, slot: '0};
      node_turn_q <= '{owner: NODE_CLASS_NONE, slot: '0};
      release_phase_q <= '0;
      release_index_q <= '0;
    end else begin
      release_phase_q <= release_phase_next;
      if (32'(release_index_next) <= RecReleases) begin
        release_index_q <= release_index_next;
      end
      turn_q <= turn_next;
      node_turn_q <= node_turn_next;
    end
  end

  assign turn_o = turn_q;
  assign node_turn_o = node_turn_q;

  // every unit, release and the command share fit in the shortest period
  `FK_ASSERT_INIT(shortest_period_fits, MinPeriod >= RecordPeriodMin)
  `FK_ASSERT_INIT(groups_counted, (1 << GroupW) >= RecUnits + 2)
  `FK_ASSERT_INIT(node_cycles_before_steps, NodeCmdFirst + 2 * NodeCmds <= NodePeriodMin)
  `FK_ASSERT(period_long_enough, 32'(frame_i.period) >= RecordPeriodMin)

endmodule
