`include "fk_assert.svh"

module fk_rtree_node
  import fk_pkg::*;
  import fk_rtree_pkg::*;
#(
    parameter  int unsigned NumPages = 65536,
    localparam int unsigned NumSets  = NumPages / 8,
    localparam int unsigned SetIdxW  = $clog2(NumSets)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic sweep_done_o,

    // upper set bits taken by the domain, changed only while the table is empty
    input domain_split_t domain_split_i,

    // a lookup reads both candidate sets of its key next cycle
    input logic         read_i,
    input lookup_t      read_ctx_i,
    input node_key_t    read_key_i,
    input fingerprint_t read_fp_i,

    // a lookup inserts next cycle
    input logic                      insert_i,
    input logic                      insert_bank_i,
    input logic        [        1:0] insert_way_i,
    input logic        [SetIdxW-1:0] insert_set_i,
    input node_entry_t               insert_entry_i,

    // node removal and filled bits, in the period's node-command cycles
    input  logic      node_slot_i,
    input  logic      node_cmd_valid_i,
    output logic      node_cmd_ready_o,
    input  node_cmd_t node_cmd_i,

    // compare of the lookup read two cycles back, from the entries registered after it
    output logic                     match_valid_o,
    output lookup_t                  match_ctx_o,
    output logic  [1:0][NumWays-1:0] way_valid_o,
    output logic  [1:0][NumWays-1:0] way_match_o,
    output logic                     match_filled_o,
    output page_t                    match_page_o,
    output gen_t                     match_gen_o,
    output logic  [1:0][SetIdxW-1:0] cmp_set_o,

    // the write of this cycle
    output logic                       wr_en_o,
    output logic                       wr_bank_o,
    output logic         [        1:0] wr_way_o,
    output logic         [SetIdxW-1:0] wr_set_o,
    output logic                       wr_valid_o,
    output node_key_t                  wr_key_o,
    output fingerprint_t               wr_fp_o
);

  localparam int unsigned EntryW = $bits(node_entry_t);

  typedef logic [SetIdxW-1:0] set_idx_t;


  // candidate sets of a key: the low domain bits on top, the folded key below them
  function automatic set_idx_t candidate(logic [31:0] value, domain_t domain, domain_split_t split);
    set_idx_t set;
    set = '0;
    for (int s = 0; s <= MaxDomainSplit; s++) begin
      if (split == domain_split_t'(s)) begin
        for (int i = 0; i < 32; i++) begin
          set[i%(SetIdxW-s)] ^= value[i];
        end
        for (int j = 0; j < s; j++) begin
          set[SetIdxW-s+j] = domain[j];
        end
      end
    end
    return set;
  endfunction

  function automatic set_idx_t bank0_set(node_key_t key, logic [31:0] fp_low, domain_split_t split);
    return candidate(fp_low ^ 32'(key), key.domain, split);
  endfunction

  function automatic set_idx_t bank1_set(node_key_t key, logic [31:0] fp_high,
                                         domain_split_t split);
    return candidate(fp_high ^ (32'(key) << 9), key.domain, split);
  endfunction

  // node table
  logic rd_en_q;
  set_idx_t [1:0] rd_set_q;
  logic wr_en_q;
  logic wr_bank_q;
  logic [1:0] wr_way_q;
  set_idx_t wr_set_q;
  node_entry_t wr_entry_q;
  node_entry_t [1:0][NumWays-1:0] rd_entry;

  fk_rtree_table #(
      .NumSets(NumSets),
      .EntryW (EntryW)
  ) u_table (
      .clk_i,
      .rst_ni,
      .sweep_done_o,
      .rd_en_i   (rd_en_q),
      .rd_set_i  (rd_set_q),
      .wr_en_i   (wr_en_q),
      .wr_bank_i (wr_bank_q),
      .wr_way_i  (wr_way_q),
      .wr_set_i  (wr_set_q),
      .wr_entry_i(wr_entry_q),
      .rd_entry_o(rd_entry)
  );

  // Every read's entries are registered in the cycle they leave the table, with the write of
  // that cycle forwarded, and compared from the registers a cycle later.
  logic data_q;
  node_entry_t [1:0][NumWays-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= 1'b0;
    end else begin
      data_q <= rd_en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_q) begin
      entry_q <= rd_entry;
    end
  end

  // Node commands read their set when accepted and write back three cycles later. One that
  // follows two cycles behind another reads before that write, which the table forwards.
  logic nc_read;
  logic rd_nc_q;
  logic cmp_nc_q;
  logic nc_check_q;
  node_cmd_t nc_rd_q;
  node_cmd_t nc_cmp_q;
  node_entry_t nc_read_entry;
  node_entry_t nc_entry;
  logic nc_change;

  assign node_cmd_ready_o = node_slot_i && sweep_done_o;
  assign nc_read = node_cmd_valid_i && node_cmd_ready_o;

  // the next read's entries replace these at the earliest at the end of this cycle
  assign nc_read_entry = entry_q[nc_cmp_q.loc.bank][nc_cmp_q.loc.way];
  assign nc_change = nc_check_q && nc_read_entry.valid && (nc_read_entry.page == nc_cmp_q.page);

  always_comb begin
    nc_entry = nc_read_entry;
    if (nc_cmp_q.op == NODE_REMOVE) begin
      nc_entry.valid = 1'b0;
    end else begin
      nc_entry.filled = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nc_check_q <= 1'b0;
    end else begin
      nc_check_q <= cmp_nc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nc_read) begin
      nc_rd_q <= node_cmd_i;
    end
    if (rd_nc_q) begin
      nc_cmp_q <= nc_rd_q;
    end
  end

  // lookup read: key, sets and slot follow the read to the compare
  logic rd_lookup_q;
  logic data_lookup_q;
  logic cmp_lookup_q;
  lookup_t rd_ctx_q;
  lookup_t data_ctx_q;
  lookup_t cmp_ctx_q;
  node_key_t rd_key_q;
  fingerprint_t rd_fp_q;
  node_key_t cmp_key_q;
  fingerprint_t cmp_fp_q;
  set_idx_t [1:0] data_set_q;
  set_idx_t [1:0] cmp_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q  <= 1'b0;
      rd_nc_q  <= 1'b0;
      cmp_nc_q <= 1'b0;
      rd_lookup_q <= 1'b0;
      data_lookup_q <= 1'b0;
      cmp_lookup_q <= 1'b0;
    end else begin
      rd_en_q  <= read_i || nc_read;
      rd_nc_q  <= nc_read;
      cmp_nc_q <= rd_nc_q;
      rd_lookup_q <= read_i;
      data_lookup_q <= rd_lookup_q;
      cmp_lookup_q <= data_lookup_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rd_set_q[0] <= bank0_set(read_key_i, read_fp_i[31:0], domain_split_i);
      rd_set_q[1] <= bank1_set(read_key_i, read_fp_i[63:32], domain_split_i);
      rd_key_q <= read_key_i;
      rd_fp_q <= read_fp_i;
      rd_ctx_q <= read_ctx_i;
    end else if (nc_read) begin
      rd_set_q[0] <= set_idx_t'(node_cmd_i.loc.set);
      rd_set_q[1] <= set_idx_t'(node_cmd_i.loc.set);
    end
    if (rd_lookup_q) begin
      data_set_q <= rd_set_q;
      data_ctx_q <= rd_ctx_q;
    end
    if (data_lookup_q) begin
      cmp_set_q <= data_set_q;
      cmp_ctx_q <= data_ctx_q;
      cmp_key_q <= rd_key_q;
      cmp_fp_q <= rd_fp_q;
    end
  end

  // compare both candidate sets
  always_comb begin
    match_filled_o = 1'b0;
    match_page_o = '0;
    match_gen_o = '0;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        way_valid_o[b][w] = entry_q[b][w].valid;
        way_match_o[b][w] = entry_q[b][w].valid && (entry_q[b][w].key == cmp_key_q) &&
            (entry_q[b][w].fp == cmp_fp_q);
        if (way_match_o[b][w]) begin
          match_filled_o = entry_q[b][w].filled;
          match_page_o = entry_q[b][w].page;
          match_gen_o = entry_q[b][w].gen;
        end
      end
    end
  end

  assign match_valid_o = cmp_lookup_q;
  assign match_ctx_o = cmp_ctx_q;
  assign cmp_set_o = cmp_set_q;

  // table write, an insert or a node command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= insert_i || nc_change;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i) begin
      wr_bank_q  <= insert_bank_i;
      wr_way_q   <= insert_way_i;
      wr_set_q   <= insert_set_i;
      wr_entry_q <= insert_entry_i;
    end else if (nc_change) begin
      wr_bank_q  <= nc_cmp_q.loc.bank;
      wr_way_q   <= nc_cmp_q.loc.way;
      wr_set_q   <= set_idx_t'(nc_cmp_q.loc.set);
      wr_entry_q <= nc_entry;
    end
  end

  assign wr_en_o = wr_en_q;
  assign wr_bank_o = wr_bank_q;
  assign wr_way_o = wr_way_q;
  assign wr_set_o = wr_set_q;
  assign wr_valid_o = wr_entry_q.valid;
  assign wr_key_o = wr_entry_q.key;
  assign wr_fp_o = wr_entry_q.fp;

  `FK_ASSERT_HANDSHAKE(node_cmd_hs, node_cmd_valid_i, node_cmd_ready_o, node_cmd_i)
  `FK_ASSERT(read_or_insert, !(read_i && insert_i))
  `FK_ASSERT(node_read_reserved, nc_read |-> !read_i && !insert_i)
  `FK_ASSERT(node_write_reserved, nc_change |-> !read_i && !insert_i)
  `FK_ASSERT(node_write_cycle_free, nc_check_q |-> !read_i && !insert_i)
  `FK_ASSERT(lookup_data_is_read, data_lookup_q |-> data_q && !cmp_nc_q)
  `FK_ASSERT(one_owner_of_entries, !(nc_check_q && cmp_lookup_q))
  `FK_ASSERT(table_one_access, !(rd_en_q && wr_en_q))
  `FK_ASSERT(no_access_in_sweep, !sweep_done_o |-> !read_i && !insert_i)
  `FK_ASSERT(split_in_range, 32'(domain_split_i) <= MaxDomainSplit)
  `FK_ASSERT_INIT(split_leaves_sets, SetIdxW > MaxDomainSplit)

endmodule
