`include "fk_assert.svh"

module fk_pgm_node
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter int unsigned UnitDepth = 2 * NodeUnitCmds,
    parameter int unsigned ReleaseDepth = 2 * NodeReleaseCmds
) (
    input logic clk_i,
    input logic rst_ni,

    input node_turn_t node_turn_i,
    input logic       sweep_done_i,

    // node commands of the record pipeline's write stage, with the turn that issued them
    input logic      push_i,
    input node_cmd_t push_cmd_i,
    input rec_turn_t turn_write_i,

    output logic      node_cmd_valid_o,
    input  logic      node_cmd_ready_i,
    output node_cmd_t node_cmd_o,

    output logic empty_o
);

  logic to_slot;
  logic to_unit;
  logic to_rel;

  // one eviction a period of each slot, served in the slot's own cycle
  logic [NumLookups-1:0] slot_valid_q;
  node_cmd_t [NumLookups-1:0] slot_cmd_q;

  logic unit_in_ready;
  logic unit_valid;
  node_cmd_t unit_head;
  logic [$clog2(UnitDepth+1)-1:0] unit_count_unused;
  logic rel_in_ready;
  logic rel_valid;
  node_cmd_t rel_head;
  logic [$clog2(ReleaseDepth+1)-1:0] rel_count_unused;

  logic take;

  always_comb begin
    to_slot = 1'b0;
    to_unit = 1'b0;
    to_rel  = 1'b0;
    if (push_i) begin
      unique case (turn_write_i.kind)
        TURN_EVICT: begin
          to_slot = turn_write_i.unit == UNIT_SLOT;
          to_unit = turn_write_i.unit != UNIT_SLOT;
        end
        TURN_FILL: to_unit = 1'b1;
        TURN_REL_OP: to_rel = 1'b1;
        default: ;
      endcase
    end
  end

  fk_fifo #(
      .Width($bits(node_cmd_t)),
      .Depth(UnitDepth)
  ) u_unit_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (to_unit),
      .in_ready_o (unit_in_ready),
      .in_data_i  (push_cmd_i),
      .out_valid_o(unit_valid),
      .out_ready_i(take && node_turn_i.owner == NODE_CLASS_UNIT),
      .out_data_o (unit_head),
      .count_o    (unit_count_unused)
  );

  fk_fifo #(
      .Width($bits(node_cmd_t)),
      .Depth(ReleaseDepth)
  ) u_rel_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (to_rel),
      .in_ready_o (rel_in_ready),
      .in_data_i  (push_cmd_i),
      .out_valid_o(rel_valid),
      .out_ready_i(take && node_turn_i.owner == NODE_CLASS_REL),
      .out_data_o (rel_head),
      .count_o    (rel_count_unused)
  );

  // each class only in its own node-command cycles
  always_comb begin
    node_cmd_valid_o = 1'b0;
    node_cmd_o = slot_cmd_q[node_turn_i.slot];
    unique case (node_turn_i.owner)
      NODE_CLASS_SLOT: node_cmd_valid_o = slot_valid_q[node_turn_i.slot];
      NODE_CLASS_UNIT: begin
        node_cmd_valid_o = unit_valid;
        node_cmd_o = unit_head;
      end
      NODE_CLASS_REL: begin
        node_cmd_valid_o = rel_valid;
        node_cmd_o = rel_head;
      end
      default: ;
    endcase
    node_cmd_valid_o = node_cmd_valid_o && sweep_done_i;
  end

  assign take = node_cmd_valid_o && node_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_cmd_q <= '0;
    end else begin
      if (take && node_turn_i.owner == NODE_CLASS_SLOT) begin
        slot_valid_q[node_turn_i.slot] <= 1'b0;
      end
      if (to_slot) begin
        slot_valid_q[turn_write_i.slot] <= 1'b1;
        slot_cmd_q[turn_write_i.slot] <= push_cmd_i;
      end
    end
  end

  assign empty_o = !(|slot_valid_q) && !unit_valid && !rel_valid;

  `FK_ASSERT(node_push_owned, push_i |-> to_slot || to_unit || to_rel)
  `FK_ASSERT(slot_cmd_not_overwritten, to_slot |-> !slot_valid_q[turn_write_i.slot])
  `FK_ASSERT(unit_no_overflow, to_unit |-> unit_in_ready)
  `FK_ASSERT(rel_no_overflow, to_rel |-> rel_in_ready)
  `FK_ASSERT(owned_cycle_taken, node_cmd_valid_o |-> node_cmd_ready_i)

endmodule
