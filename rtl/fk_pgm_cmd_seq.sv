`include "fk_assert.svh"

module fk_pgm_cmd_seq
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned SeqIdxW = $clog2(NumSeqs)
) (
    input logic clk_i,
    input logic rst_ni,

    // a finished command that changed its sequences
    input logic                      finish_i,
    input opcode_e                   opcode_i,
    input logic    [    SeqIdxW-1:0] seq_i,
    input logic    [    SeqIdxW-1:0] dst_i,
    input tenant_t                   tenant_i,
    input logic                      speculative_i,
    input len_t                      len_i,
    input len_t                      new_len_i,
    input logic                      applied_i,
    input logic    [SpecEntries-1:0] entry_valid_i,

    // the lengths a lookup mapped
    input logic lookup_done_i,
    input seq_t lookup_seq_i,
    input len_t lookup_len_i,

    // registered read of a command's sequence and its FORK destination
    input  logic                      read_i,
    input  logic    [    SeqIdxW-1:0] read_seq_i,
    input  logic    [    SeqIdxW-1:0] read_dst_i,
    output logic                      rec_valid_o,
    output tenant_t                   rec_owner_o,
    output len_t                      rec_committed_o,
    output len_t                      rec_spec_o,
    output len_t                      rec_pinned_o,
    output logic    [SpecEntries-1:0] rec_entry_valid_o,
    output logic                      dst_valid_o,
    output tenant_t                   dst_owner_o,
    output len_t                      dst_spec_o,

    output logic    [NumSeqs-1:0] valid_o,
    output tenant_t [NumSeqs-1:0] owner_o,
    output len_t    [NumSeqs-1:0] spec_o
);

  logic    [    NumSeqs-1:0]                  valid_q;
  tenant_t [    NumSeqs-1:0]                  owner_q;
  len_t    [    NumSeqs-1:0]                  committed_q;
  len_t    [    NumSeqs-1:0]                  spec_q;
  len_t    [    NumSeqs-1:0]                  pinned_q;
  logic    [    NumSeqs-1:0][SpecEntries-1:0] entry_valid_q;

  // read registers
  logic                                       rec_valid_q;
  tenant_t                                    rec_owner_q;
  len_t                                       rec_committed_q;
  len_t                                       rec_spec_q;
  len_t                                       rec_pinned_q;
  logic    [SpecEntries-1:0]                  rec_entry_valid_q;
  logic                                       dst_valid_q;
  tenant_t                                    dst_owner_q;
  len_t                                       dst_spec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_owner_q <= '0;
      rec_committed_q <= '0;
      rec_spec_q <= '0;
      rec_pinned_q <= '0;
      rec_entry_valid_q <= '0;
      dst_valid_q <= 1'b0;
      dst_owner_q <= '0;
      dst_spec_q <= '0;
    end else if (read_i) begin
      rec_valid_q <= valid_q[read_seq_i];
      rec_owner_q <= owner_q[read_seq_i];
      rec_committed_q <= committed_q[read_seq_i];
      rec_spec_q <= spec_q[read_seq_i];
      rec_pinned_q <= pinned_q[read_seq_i];
      rec_entry_valid_q <= entry_valid_q[read_seq_i];
      dst_valid_q <= valid_q[read_dst_i];
      dst_owner_q <= owner_q[read_dst_i];
      dst_spec_q <= spec_q[read_dst_i];
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_owner_o = rec_owner_q;
  assign rec_committed_o = rec_committed_q;
  assign rec_spec_o = rec_spec_q;
  assign rec_pinned_o = rec_pinned_q;
  assign rec_entry_valid_o = rec_entry_valid_q;
  assign dst_valid_o = dst_valid_q;
  assign dst_owner_o = dst_owner_q;
  assign dst_spec_o = dst_spec_q;

  assign valid_o = valid_q;
  assign owner_o = owner_q;
  assign spec_o = spec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSeqs; s++) begin
        valid_q[s] <= 1'b0;
        owner_q[s] <= '0;
        committed_q[s] <= '0;
        spec_q[s] <= '0;
        pinned_q[s] <= '0;
        entry_valid_q[s] <= '0;
      end
    end else begin
      if (lookup_done_i) begin
        committed_q[lookup_seq_i] <= lookup_len_i;
        spec_q[lookup_seq_i] <= lookup_len_i;
      end

      if (finish_i) begin
        unique case (opcode_i)
          OP_OPEN: begin
            valid_q[seq_i] <= 1'b1;
            owner_q[seq_i] <= tenant_i;
            committed_q[seq_i] <= '0;
            spec_q[seq_i] <= '0;
            pinned_q[seq_i] <= '0;
            entry_valid_q[seq_i] <= '0;
          end
          OP_APPEND: begin
            if (applied_i) begin
              spec_q[seq_i] <= new_len_i;
              if (!speculative_i) begin
                committed_q[seq_i] <= new_len_i;
              end
              entry_valid_q[seq_i] <= entry_valid_i;
            end
          end
          OP_COMMIT: begin
            committed_q[seq_i] <= new_len_i;
            spec_q[seq_i] <= new_len_i;
            entry_valid_q[seq_i] <= '0;
          end
          OP_FORK: begin
            committed_q[dst_i] <= len_i;
            spec_q[dst_i] <= len_i;
            pinned_q[dst_i] <= '0;
            entry_valid_q[dst_i] <= '0;
          end
          OP_FREE: begin
            valid_q[seq_i] <= 1'b0;
            committed_q[seq_i] <= '0;
            spec_q[seq_i] <= '0;
            pinned_q[seq_i] <= '0;
            entry_valid_q[seq_i] <= '0;
          end
          OP_PIN, OP_UNPIN: begin
            pinned_q[seq_i] <= new_len_i;
          end
          default: ;
        endcase
      end
    end
  end

  // The read is taken a cycle before the command's decode uses it, which keeps the table's
  // read multiplexer off the decode path. A lookup end can write another sequence in that cycle,
  // never the one read, because a command waits while a lookup holds its sequences.
  `FK_ASSERT(one_writer, !(finish_i && lookup_done_i))
  `FK_ASSERT(read_without_finish, read_i |-> !finish_i)
  `FK_ASSERT(read_beside_lookup, read_i && lookup_done_i |-> lookup_seq_i != seq_t'(read_seq_i))

endmodule
