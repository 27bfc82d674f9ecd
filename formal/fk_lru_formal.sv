`include "fk_assert.svh"

// The harness passes on only the requests that fk_pgm can make, and keeps a shadow of the list
// as a rank per page.
module fk_lru_formal
  import fk_pkg::*;
#(
    parameter int unsigned NumPages = 4,
    localparam int unsigned IndexW = $clog2(NumPages),
    localparam int unsigned CountW = IndexW + 1
) (
    input logic              clk_i,
    input logic              reset_request_i,
    input logic              valid_i,
    input logic [       1:0] op_i,
    input logic [IndexW-1:0] page_i,
    input logic              has_parent_i,
    input logic [IndexW-1:0] parent_i
);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  logic rst_ni;
  logic started_q = 1'b0;

  // the first cycle is always in reset, later resets come at any time
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // tree, loaded during reset: the parent of the page named on page_i
  logic [NumPages-1:0] has_parent_q;
  index_t parent_q[NumPages];
  logic evict;
  index_t head;

  // an evicted page leaves the tree
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      has_parent_q[page_i] <= has_parent_i && (parent_i != page_i);
      parent_q[page_i] <= parent_i;
    end else if (evict) begin
      has_parent_q[head] <= 1'b0;
    end
  end

  // shadow list, as of the requests taken
  logic [NumPages-1:0] member_q;
  index_t rank_q[NumPages];
  count_t count;
  logic [NumPages-1:0] has_child_member;
  logic [NumPages-1:0] has_child;
  logic [NumPages-1:0] children_in;
  logic head_found;
  logic [NumPages-1:0] parent_in;

  always_comb begin
    count = '0;
    head_found = 1'b0;
    head = '0;
    for (int p = 0; p < NumPages; p++) begin
      count = count + count_t'(member_q[p]);
      if (member_q[p] && rank_q[p] == '0) begin
        head_found = 1'b1;
        head = index_t'(p);
      end
    end
    for (int p = 0; p < NumPages; p++) begin
      parent_in[p] = has_parent_q[p] && member_q[parent_q[p]];
      has_child_member[p] = 1'b0;
      has_child[p] = 1'b0;
      children_in[p] = 1'b1;
      for (int c = 0; c < NumPages; c++) begin
        if (has_parent_q[c] && parent_q[c] == index_t'(p)) begin
          has_child_member[p] |= member_q[c];
          has_child[p] = 1'b1;
          children_in[p] &= member_q[c];
        end
      end
    end
  end

  // pops whose answer the requester has not seen yet
  logic [1:0] pop_valid_q;
  logic [1:0] pop_empty_q;
  index_t pop_page_q[2];
  logic [NumPages-1:0] pop_pending;

  always_comb begin
    pop_pending = '0;
    for (int s = 0; s < 2; s++) begin
      if (pop_valid_q[s] && !pop_empty_q[s]) begin
        pop_pending[pop_page_q[s]] = 1'b1;
      end
    end
  end

  // A page enters the list only when its children are on it and its parent is not, and a hit
  // unlinks a parent before its child. Only a leaf enters at the head. An unlink may also name a
  // page popped whose answer has not come back, which fk_lru must drop.
  logic take;
  lru_op_e op;
  lru_req_t req;
  logic unlink_drop;

  assign op = lru_op_e'(op_i);
  always_comb begin
    take = 1'b0;
    if (valid_i) begin
      unique case (op)
        LRU_INSERT: begin
          take = !member_q[page_i] && !pop_pending[page_i] && children_in[page_i] &&
              !parent_in[page_i];
        end
        LRU_INSERT_HEAD: begin
          take = !member_q[page_i] && !pop_pending[page_i] && !has_child[page_i] &&
              !parent_in[page_i];
        end
        LRU_UNLINK: take = pop_pending[page_i] || (member_q[page_i] && !parent_in[page_i]);
        default: take = 1'b1;
      endcase
    end
  end
  assign unlink_drop = !member_q[page_i];
  assign evict = take && op == LRU_POP && head_found;

  always_comb begin
    req = '0;
    req.op = op;
    req.page = page_t'(page_i);
  end

  logic rsp_valid;
  lru_rsp_t rsp;
  logic empty;

  fk_lru #(
      .Build   (BUILD_SMALL),
      .NumPages(NumPages)
  ) dut (
      .clk_i,
      .rst_ni,
      .req_valid_i(take),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .empty_o    (empty)
  );

  // shadow update, and the list one cycle older, which the second stage has applied
  logic [NumPages-1:0] member_old_q;
  index_t rank_old_q[NumPages];
  logic last_valid_q;
  lru_op_e last_op_q;
  index_t last_page_q;
  logic last_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
      member_old_q <= '0;
      last_valid_q <= 1'b0;
      last_op_q <= LRU_INSERT;
      last_page_q <= '0;
      last_drop_q <= 1'b0;
      pop_valid_q <= '0;
      pop_empty_q <= '0;
      for (int p = 0; p < NumPages; p++) begin
        rank_q[p] <= '0;
        rank_old_q[p] <= '0;
      end
      for (int s = 0; s < 2; s++) begin
        pop_page_q[s] <= '0;
      end
    end else begin
      member_old_q <= member_q;
      rank_old_q <= rank_q;
      last_valid_q <= take;
      last_op_q <= op;
      last_page_q <= page_i;
      last_drop_q <= take && op == LRU_UNLINK && unlink_drop;

      if (take && op == LRU_INSERT) begin
        member_q[page_i] <= 1'b1;
        rank_q[page_i] <= index_t'(count);
      end
      if (take && op == LRU_INSERT_HEAD) begin
        member_q[page_i] <= 1'b1;
        rank_q[page_i] <= '0;
        for (int p = 0; p < NumPages; p++) begin
          if (member_q[p]) begin
            rank_q[p] <= rank_q[p] + index_t'(1);
          end
        end
      end
      if (take && op == LRU_UNLINK && !unlink_drop) begin
        member_q[page_i] <= 1'b0;
        for (int p = 0; p < NumPages; p++) begin
          if (member_q[p] && rank_q[p] > rank_q[page_i]) begin
            rank_q[p] <= rank_q[p] - index_t'(1);
          end
        end
      end
      if (take && op == LRU_POP && head_found) begin
        member_q[head] <= 1'b0;
        for (int p = 0; p < NumPages; p++) begin
          if (member_q[p] && rank_q[p] != '0) begin
            rank_q[p] <= rank_q[p] - index_t'(1);
          end
        end
      end

      pop_valid_q[0] <= take && op == LRU_POP;
      pop_empty_q[0] <= !head_found;
      pop_page_q[0] <= head;
      pop_valid_q[1] <= pop_valid_q[0];
      pop_empty_q[1] <= pop_empty_q[0];
      pop_page_q[1] <= pop_page_q[0];
    end
  end

  // properties
  count_t count_old;
  logic [NumPages-1:0] ranks_distinct;
  logic [NumPages-1:0] head_right;
  logic [NumPages-1:0] tail_right;
  logic [NumPages-1:0] links_agree;
  logic answer_right;
  logic count_right;
  logic head_is_leaf;
  logic [NumPages-1:0] children_ahead;
  logic stage_matches;
  logic forward_matches;
  logic links_read_right;

  always_comb begin
    count_old = '0;
    for (int p = 0; p < NumPages; p++) begin
      count_old = count_old + count_t'(member_old_q[p]);
    end
    for (int p = 0; p < NumPages; p++) begin
      ranks_distinct[p] = !member_q[p] || (count_t'(rank_q[p]) < count);
      for (int q = 0; q < NumPages; q++) begin
        if (p != q && member_q[p] && member_q[q] && rank_q[p] == rank_q[q]) begin
          ranks_distinct[p] = 1'b0;
        end
      end
      head_right[p] = !member_old_q[p] || rank_old_q[p] != '0 ||
          (dut.head_q == IndexW'(p));
      tail_right[p] = !member_old_q[p] || count_t'(rank_old_q[p]) != count_old - count_t'(1) ||
          (dut.tail_q == IndexW'(p));
      links_agree[p] = 1'b1;
      for (int q = 0; q < NumPages; q++) begin
        if (member_old_q[p] && member_old_q[q] &&
            count_t'(rank_old_q[q]) == count_t'(rank_old_q[p]) + count_t'(1)) begin
          links_agree[p] &= (dut.u_next_ram.g_flops.mem_q[p] == IndexW'(q)) &&
              (dut.u_prev_ram.g_flops.mem_q[q] == IndexW'(p));
        end
      end
    end
    count_right = (dut.count_q == count);
    answer_right = (rsp_valid == pop_valid_q[1]) &&
        (!rsp_valid || (rsp.empty == pop_empty_q[1] &&
                        (rsp.empty || rsp.page == page_t'(pop_page_q[1]))));
    head_is_leaf = !(take && op == LRU_POP && head_found && has_child_member[head]);
    for (int c = 0; c < NumPages; c++) begin
      children_ahead[c] = !(member_q[c] && has_parent_q[c] && member_q[parent_q[c]]) ||
          (rank_q[c] < rank_q[parent_q[c]]);
    end

    // The pipeline of fk_lru against the requests taken. Links of a page that is not on the
    // list may never have been written, so the simulator compares them with ===.
    stage_matches = (dut.b_valid_q == last_valid_q) &&
        (!last_valid_q || (dut.b_op_q == last_op_q && dut.b_page_q == last_page_q &&
                           dut.b_drop_q == last_drop_q)) &&
        (dut.b_count_q == count_old) &&
        (dut.popped_valid_q == (pop_valid_q[1] && !pop_empty_q[1])) &&
        (!dut.popped_valid_q || dut.popped_page_q == pop_page_q[1]);
    forward_matches =
        (!dut.prev_fwd_valid_q || dut.u_prev_ram.g_flops.mem_q[dut.prev_fwd_addr_q] === dut.prev_fwd_data_q) &&
        (!dut.next_fwd_valid_q || dut.u_next_ram.g_flops.mem_q[dut.next_fwd_addr_q] === dut.next_fwd_data_q);
    links_read_right = !dut.b_valid_q ||
        (dut.b_op_q == LRU_UNLINK && dut.prev_of_page === dut.u_prev_ram.g_flops.mem_q[dut.b_page_q] &&
         dut.next_of_page === dut.u_next_ram.g_flops.mem_q[dut.b_page_q]) ||
        (dut.b_op_q == LRU_POP && dut.next_of_page === dut.u_next_ram.g_flops.mem_q[dut.head_q]) ||
        (dut.b_op_q == LRU_INSERT) || (dut.b_op_q == LRU_INSERT_HEAD);
  end

`ifdef FORMAL
  // the traces the cover task must reach
  logic unlink_middle;
  assign unlink_middle = take && op == LRU_UNLINK && !unlink_drop && rank_q[page_i] != '0 &&
      count_t'(rank_q[page_i]) != count - count_t'(1);

  always_comb begin
    if (rst_ni) begin
      cover (evict && count == count_t'(NumPages));
      cover (take && op == LRU_UNLINK && unlink_drop);
      cover (unlink_middle);
      cover (evict && count == count_t'(3) && last_valid_q && last_op_q == LRU_INSERT_HEAD);
      cover (rsp_valid && !rsp.empty && has_parent_q == '0 && dut.head_q == dut.tail_q &&
             count == count_t'(1));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (&ranks_distinct);
      assert (count_right);
      assert (&head_right);
      assert (&tail_right);
      assert (&links_agree);
      assert (answer_right);
      assert (head_is_leaf);
      assert (&children_ahead);
      assert (stage_matches);
      assert (forward_matches);
      assert (links_read_right);
    end
  end
`else
  `FK_ASSERT(shadow_ranks_distinct, &ranks_distinct)
  `FK_ASSERT(count_matches_list, count_right)
  `FK_ASSERT(head_is_oldest, &head_right)
  `FK_ASSERT(tail_is_newest, &tail_right)
  `FK_ASSERT(next_and_prev_agree, &links_agree)
  `FK_ASSERT(pop_answers_in_order, answer_right)
  `FK_ASSERT(pop_takes_a_leaf, head_is_leaf)
  `FK_ASSERT(children_ahead_of_parent, &children_ahead)
  `FK_ASSERT(stage_matches_requests, stage_matches)
  `FK_ASSERT(forward_matches_ram, forward_matches)
  `FK_ASSERT(read_links_match_ram, links_read_right)
`endif

  logic unused;
  assign unused = ^{empty};

endmodule
