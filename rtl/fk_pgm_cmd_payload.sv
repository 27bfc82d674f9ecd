`include "fk_assert.svh"

module fk_pgm_cmd_payload
  import fk_pkg::*;
#(
    parameter  int unsigned NumSeqs = num_seqs(BUILD_LARGE),
    localparam int unsigned SeqIdxW = $clog2(NumSeqs)
) (
    input logic clk_i,
    input logic rst_ni,

    // reads at a command's acceptance, and of the speculative record for a teardown FREE
    input  logic                                 accept_i,
    input  logic        [       SeqIdxW-1:0]     accept_seq_i,
    input  logic                                 reread_i,
    input  seq_t                                 seq_i,
    input  seq_t                                 dst_i,
    output spec_entry_t [   SpecEntries-1:0]     spec_o,

    // writes when a command finishes or a lookup ends
    input logic                                  spec_write_i,
    input spec_entry_t  [   SpecEntries-1:0]     spec_i,
    input logic                                  open_i,
    input logic                                  fork_i,
    input logic                                  lookup_i,
    input seq_t                                  lookup_seq_i,
    input page_t                                 lookup_anchor_i,
    input logic         [          BlockW:0]     lookup_depth_i,

    // anchor writes, also seen by the packet checks
    output logic                                 anchor_we_o,
    output seq_t                                 anchor_seq_o,
    output page_t                                anchor_o,
    output logic        [          BlockW:0]     anchor_depth_o
);

  logic spec_req;
  logic spec_we;
  logic [SeqIdxW-1:0] spec_addr;
  page_t anchor_rdata;
  logic [BlockW:0] depth_rdata;
  logic decode_q;
  page_t anchor_q;
  logic [BlockW:0] depth_q;

  assign spec_req = accept_i || reread_i || spec_we;
  assign spec_we = spec_write_i;
  assign spec_addr = accept_i ? accept_seq_i : seq_i[SeqIdxW-1:0];

  fk_ram_1rw #(
      .Width($bits(spec_entry_t) * SpecEntries),
      .Depth(NumSeqs)
  ) u_spec_ram (
      .clk_i,
      .req_i  (spec_req),
      .we_i   (spec_we),
      .addr_i (spec_addr),
      .wdata_i(spec_i),
      .rdata_o(spec_o)
  );

  // a FORK gives the destination the anchor read at its acceptance
  always_comb begin
    anchor_we_o = open_i || fork_i || lookup_i;
    anchor_seq_o = seq_i;
    anchor_o = anchor_q;
    anchor_depth_o = depth_q;
    if (open_i) begin
      anchor_o = '1;
      anchor_depth_o = '0;
    end
    if (fork_i) begin
      anchor_seq_o = dst_i;
    end
    if (lookup_i) begin
      anchor_seq_o = lookup_seq_i;
      anchor_o = lookup_anchor_i;
      anchor_depth_o = lookup_depth_i;
    end
  end

  fk_ram_1r1w #(
      .Width(PageW + BlockW + 1),
      .Depth(NumSeqs)
  ) u_anchor_ram (
      .clk_i,
      .we_i   (anchor_we_o),
      .waddr_i(anchor_seq_o[SeqIdxW-1:0]),
      .wdata_i({anchor_o, anchor_depth_o}),
      .re_i   (accept_i),
      .raddr_i(accept_seq_i),
      .rdata_o({anchor_rdata, depth_rdata})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_q <= 1'b0;
      anchor_q <= '0;
      depth_q <= '0;
    end else begin
      decode_q <= accept_i;
      if (decode_q) begin
        anchor_q <= anchor_rdata;
        depth_q  <= depth_rdata;
      end
    end
  end

  `FK_ASSERT(one_spec_access, $onehot0({accept_i, reread_i, spec_write_i}))
  `FK_ASSERT(one_anchor_write, $onehot0({open_i, fork_i, lookup_i}))

endmodule
