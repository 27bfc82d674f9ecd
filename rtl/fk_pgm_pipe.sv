`include "fk_assert.svh"

module fk_pgm_pipe
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumPages = num_pages(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic uop_valid_i,
    input uop_t uop_i,

    // results, two cycles after issue
    output logic     rsp_valid_o,
    output uop_rsp_t rsp_o,

    // side effects of the write stage
    output logic     lru_req_valid_o,
    output lru_req_t lru_req_o,
    input  logic     lru_rsp_valid_i,
    input  lru_rsp_t lru_rsp_i,

    output logic  free_push_o,
    output page_t free_page_o,

    output logic      node_cmd_push_o,
    output node_cmd_t node_cmd_o,

    output logic  child_push_o,
    output logic  child_inc_o,
    output page_t child_page_o,

    output logic     step_map_push_o,
    output map_req_t step_map_o,

    output logic evict_done_o,

    output logic    usage_inc_o,
    output logic    usage_dec_o,
    output logic    pinned_inc_o,
    output logic    pinned_dec_o,
    output tenant_t account_tenant_o,
    output logic    lookup_charged_o,
    output lookup_t lookup_charged_id_o,

    // shared bit of one page for the packet checks, a cycle after the read
    input  logic  shared_re_i,
    input  page_t shared_page_i,
    output logic  shared_o,

    output page_counts_t page_counts_o,
    output logic         sweeping_o,

    // page of stage one, and whether a filled bit of it still waits for its cycle
    output page_t s1_page_o,
    input  logic  fill_pending_i
);

  // a pool under 16 pages keeps two sets, so the set address never has zero width
  localparam int unsigned NumSets = (NumPages >= 16) ? NumPages / 8 : 2;
  localparam int unsigned SetAddrW = $clog2(NumSets);
  localparam int unsigned PageAddrW = $clog2(NumPages);
  // an insert follows the allocation of its page by a fixed gap of the lookup schedule, and
  // the allocation's record is then six cycles old at the insert's stage one
  localparam int unsigned InsertGap = PgmStepLat + 3;
  localparam int unsigned HistoryDepth = InsertGap - 2;

  typedef logic [SetAddrW-1:0] set_addr_t;

  // The upper set bits are the tenant's, so only a tenant's own pairs can fill its candidate
  // sets. Each lower bit is the parity of three page bits and two tenant bits, on other taps in
  // each bank: the page bits spread a run of pages over the sets of the part, and the tenant
  // bits spread the pairs of many tenants on one page over the sets.
  localparam int unsigned TenantIdxW = $clog2(num_tenants(Build));
  localparam int unsigned PartW = (SetAddrW < TenantIdxW) ? SetAddrW : TenantIdxW;
  localparam int unsigned SpreadW = SetAddrW - PartW;

  function automatic set_addr_t hash0(tenant_t tenant, page_t page);
    set_addr_t set;
    for (int j = 0; j < SpreadW; j++) begin
      set[j] = page[j] ^ page[(j+8)%PageW] ^ page[(j+9)%PageW] ^ tenant[(5*j)%TenantW] ^
          tenant[(5*j+5)%TenantW];
    end
    for (int j = 0; j < PartW; j++) begin
      set[SpreadW+j] = tenant[j];
    end
    return set;
  endfunction

  function automatic set_addr_t hash1(tenant_t tenant, page_t page);
    set_addr_t set;
    for (int j = 0; j < SpreadW; j++) begin
      set[j] = page[j] ^ page[(j+7)%PageW] ^ page[(j+15)%PageW] ^ tenant[(5*j)%TenantW] ^
          tenant[(5*j+1)%TenantW];
    end
    for (int j = 0; j < PartW; j++) begin
      set[SpreadW+j] = tenant[j];
    end
    return set;
  endfunction

  // stage one registers
  logic s1_valid_q;
  uop_t s1_q;
  set_addr_t s1_set0_q;
  set_addr_t s1_set1_q;

  // stage two registers
  logic s2_valid_q;
  uop_t s2_q;
  logic s2_write_rec_q;
  pgm_rec_t s2_rec_q;
  logic s2_write_set0_q;
  logic s2_write_set1_q;
  set_addr_t s2_set0_q;
  set_addr_t s2_set1_q;
  charge_set_t s2_charge0_q;
  charge_set_t s2_charge1_q;
  logic s2_ok_q;
  logic s2_charge_full_q;
  logic s2_new_pair_q;
  logic s2_credit_q;
  logic s2_transition_q;
  page_state_e s2_old_state_q;
  page_state_e s2_new_state_q;
  logic s2_free_push_q;
  logic s2_lru_insert_q;
  logic s2_lru_head_q;
  logic s2_lru_unlink_q;
  logic s2_evicted_q;
  logic s2_removed_q;
  logic s2_evict_has_parent_q;
  page_t s2_evict_parent_q;

  // last written words
  logic w_rec_valid_q;
  page_t w_rec_page_q;
  pgm_rec_t w_rec_q;
  logic w_set0_valid_q;
  set_addr_t w_set0_q;
  charge_set_t w_charge0_q;
  logic w_set1_valid_q;
  set_addr_t w_set1_q;
  charge_set_t w_charge1_q;

  // older written words, for inserts that skip the record read
  logic [HistoryDepth-1:0] hist_valid_q;
  page_t [HistoryDepth-1:0] hist_page_q;
  pgm_rec_t [HistoryDepth-1:0] hist_rec_q;

  // step allocations of the last InsertGap cycles
  logic [InsertGap-1:0] alloc_line_valid_q;
  page_t [InsertGap-1:0] alloc_line_page_q;
  logic insert_skip;
  logic s1_skip_q;
  logic s1_hist_hit;

  // page taken off the lru list and not yet evicted
  logic popped_valid_q;
  page_t popped_page_q;

  page_counts_t counts_q;

  // charge entries hold their valid bits in ram, so the sets are cleared after reset
  logic sweeping_q;
  set_addr_t sweep_addr_q;

  pgm_rec_t rec_rdata;
  charge_set_t charge0_rdata;
  charge_set_t charge1_rdata;
  logic rec_re;
  logic charge_re;

  // stage one results
  pgm_rec_t old_rec;
  charge_set_t old_charge0;
  charge_set_t old_charge1;
  pgm_rec_t new_rec;
  charge_set_t new_charge0;
  charge_set_t new_charge1;
  page_state_e old_state;
  page_state_e new_state;
  logic acquire_hit;
  logic evict_ok;
  logic evict_relist;
  logic remove_unfilled;
  // A node whose FILL has ended is filled for releases even while its filled bit still waits for
  // its cycle, because the bit can wait most of a period and a FREE may pass its fence before it.
  logic filled_now;
  logic charge_hit;
  logic slot_hit;
  logic table_hit;
  logic charge_full;
  logic new_pair;
  logic credit;
  logic apply;
  logic write_set0;
  logic write_set1;
  logic still_popped;
  pgm_rec_t base_rec;

  // An insert of the page that a step allocated InsertGap cycles earlier takes the record
  // from the write history instead of the RAM.
  assign insert_skip = uop_valid_i && uop_i.src == SRC_STEP && uop_i.insert &&
      alloc_line_valid_q[InsertGap-1] && alloc_line_page_q[InsertGap-1] == uop_i.page;

  // ram reads in stage zero
  assign rec_re = uop_valid_i && !uop_i.pop && !insert_skip;
  assign charge_re = uop_valid_i && (uop_i.charge_inc || uop_i.charge_dec);

  fk_ram_1r1w #(
      .Width($bits(pgm_rec_t)),
      .Depth(NumPages)
  ) u_rec_ram (
      .clk_i,
      .we_i   (s2_valid_q && s2_write_rec_q),
      .waddr_i(PageAddrW'(s2_q.page)),
      .wdata_i(s2_rec_q),
      .re_i   (rec_re),
      .raddr_i(PageAddrW'(uop_i.page)),
      .rdata_o(rec_rdata)
  );

  fk_ram_1r1w #(
      .Width($bits(charge_set_t)),
      .Depth(NumSets)
  ) u_charge0_ram (
      .clk_i,
      .we_i   (sweeping_q || (s2_valid_q && s2_write_set0_q)),
      .waddr_i(sweeping_q ? sweep_addr_q : s2_set0_q),
      .wdata_i(sweeping_q ? '0 : s2_charge0_q),
      .re_i   (charge_re),
      .raddr_i(hash0(uop_i.tenant, uop_i.page)),
      .rdata_o(charge0_rdata)
  );

  fk_ram_1r1w #(
      .Width($bits(charge_set_t)),
      .Depth(NumSets)
  ) u_charge1_ram (
      .clk_i,
      .we_i   (sweeping_q || (s2_valid_q && s2_write_set1_q)),
      .waddr_i(sweeping_q ? sweep_addr_q : s2_set1_q),
      .wdata_i(sweeping_q ? '0 : s2_charge1_q),
      .re_i   (charge_re),
      .raddr_i(hash1(uop_i.tenant, uop_i.page)),
      .rdata_o(charge1_rdata)
  );

  // shared bits for the packet checks, written with every record
  function automatic logic shared_of(logic [RefW-1:0] refs, logic tree, logic filled);
    return refs > RefW'(1) || (tree && filled);
  endfunction

  logic  shared_rdata;
  page_t shared_page_q;

  fk_ram_1r1w #(
      .Width(1),
      .Depth(NumPages)
  ) u_shared_ram (
      .clk_i,
      .we_i   (s2_valid_q && s2_write_rec_q),
      .waddr_i(PageAddrW'(s2_q.page)),
      .wdata_i(shared_of(s2_rec_q.rec.refs, s2_rec_q.rec.tree, s2_rec_q.rec.filled)),
      .re_i   (shared_re_i),
      .raddr_i(PageAddrW'(shared_page_i)),
      .rdata_o(shared_rdata)
  );

  assign s1_page_o = s1_q.page;

  always_comb begin
    shared_o = shared_rdata;
    if (w_rec_valid_q && w_rec_page_q == shared_page_q) begin
      shared_o = shared_of(w_rec_q.rec.refs, w_rec_q.rec.tree, w_rec_q.rec.filled);
    end
    if (s2_valid_q && s2_write_rec_q && s2_q.page == shared_page_q) begin
      shared_o = shared_of(s2_rec_q.rec.refs, s2_rec_q.rec.tree, s2_rec_q.rec.filled);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_page_q <= '0;
    end else if (shared_re_i) begin
      shared_page_q <= shared_page_i;
    end
  end

  // A read meets the write of the stage ahead in its own cycle and gets the old word, so the word
  // written a cycle ago replaces it. The write stage holds the next newer word.
  always_comb begin
    old_rec = rec_rdata;
    s1_hist_hit = 1'b0;
    if (s1_skip_q) begin
      for (int i = HistoryDepth - 1; i >= 0; i--) begin
        if (hist_valid_q[i] && hist_page_q[i] == s1_q.page) begin
          old_rec = hist_rec_q[i];
          s1_hist_hit = 1'b1;
        end
      end
    end
    if (w_rec_valid_q && w_rec_page_q == s1_q.page) begin
      old_rec = w_rec_q;
    end
    if (s2_valid_q && s2_write_rec_q && s2_q.page == s1_q.page) begin
      old_rec = s2_rec_q;
    end

    old_charge0 = charge0_rdata;
    if (w_set0_valid_q && w_set0_q == s1_set0_q) begin
      old_charge0 = w_charge0_q;
    end
    if (s2_valid_q && s2_write_set0_q && s2_set0_q == s1_set0_q) begin
      old_charge0 = s2_charge0_q;
    end

    old_charge1 = charge1_rdata;
    if (w_set1_valid_q && w_set1_q == s1_set1_q) begin
      old_charge1 = w_charge1_q;
    end
    if (s2_valid_q && s2_write_set1_q && s2_set1_q == s1_set1_q) begin
      old_charge1 = s2_charge1_q;
    end
  end

  // stage one: record before the operation, a clean one for an allocation
  always_comb begin
    base_rec = old_rec;
    if (s1_q.alloc) begin
      base_rec = '0;
      base_rec.rec.owner = s1_q.tenant;
      base_rec.rec.gen = s1_q.fresh ? '0 : old_rec.rec.gen;
    end
  end

  // stage one: page record
  always_comb begin
    pgm_rec_t base;

    base = base_rec;
    old_state = s1_q.alloc ? PS_FREE :
        state_of(old_rec.rec.pins != '0, old_rec.rec.refs != '0, old_rec.rec.tree);

    acquire_hit = (old_state != PS_FREE) && old_rec.rec.tree && old_rec.rec.filled &&
        (old_rec.rec.gen == s1_q.gen);

    still_popped = popped_valid_q && (popped_page_q == s1_q.page) &&
        !(s2_valid_q && s2_lru_insert_q && s2_q.page == s1_q.page);
    // A popped page whose child decrement is still on its way goes back to the tail of the
    // list instead, because the schedule pops before every queued decrement has landed.
    evict_ok = (old_state == PS_EVICTABLE) && still_popped && old_rec.rec.children == '0;
    evict_relist = s1_valid_q && s1_q.evict && (old_state == PS_EVICTABLE) && still_popped &&
        old_rec.rec.children != '0;

    apply = s1_valid_q && !s1_q.pop && !charge_full && (!s1_q.acquire || acquire_hit) &&
        (!s1_q.evict || evict_ok);

    new_rec = base;
    if (s1_q.ref_inc) begin
      new_rec.rec.refs = base.rec.refs + RefW'(1);
    end
    if (s1_q.ref_dec) begin
      new_rec.rec.refs = base.rec.refs - RefW'(1);
    end
    if (s1_q.pin_inc) begin
      new_rec.rec.pins = base.rec.pins + PinW'(1);
    end
    if (s1_q.pin_dec) begin
      new_rec.rec.pins = base.rec.pins - PinW'(1);
    end
    if (s1_q.child_inc) begin
      new_rec.rec.children = base.rec.children + ChildW'(1);
    end
    if (s1_q.child_dec) begin
      new_rec.rec.children = base.rec.children - ChildW'(1);
    end
    if (s1_q.insert) begin
      new_rec.rec.tree = 1'b1;
      new_rec.rec.loc = s1_q.loc;
      new_rec.has_parent = s1_q.has_parent;
      new_rec.parent = s1_q.parent;
    end
    if (s1_q.set_filled) begin
      new_rec.rec.filled = 1'b1;
    end
    if (s1_q.evict) begin
      new_rec.rec.tree = 1'b0;
    end
    if (s1_q.acquire || s1_q.alloc) begin
      new_rec.rec.owner = s1_q.tenant;
    end
    if (s1_q.charge_inc && (slot_hit || (!table_hit && !base.charge_valid))) begin
      new_rec.charge_valid  = 1'b1;
      new_rec.charge_tenant = s1_q.tenant;
      new_rec.charge_count  = slot_hit ? base.charge_count + ChargeCountW'(1) : ChargeCountW'(1);
    end
    if (s1_q.charge_dec && slot_hit) begin
      new_rec.charge_count = base.charge_count - ChargeCountW'(1);
      new_rec.charge_valid = (base.charge_count != ChargeCountW'(1));
    end

    // A release that leaves an unfilled node unreferenced, unpinned and without children
    // removes it, in the release's own node-command cycle. A command's last release lists such
    // a node for the next eviction instead, and a child-count decrement leaves an unfilled
    // parent on the list, where it is evicted as a leaf in its turn. Neither then costs more
    // than its reserved cycles.
    filled_now = new_rec.rec.filled || fill_pending_i;
    remove_unfilled = s1_q.src == SRC_REL && (s1_q.ref_dec || s1_q.pin_dec) &&
        new_rec.rec.tree && !filled_now && new_rec.rec.refs == '0 &&
        new_rec.rec.pins == '0 && new_rec.rec.children == '0;
    if (remove_unfilled) begin
      new_rec.rec.tree = 1'b0;
    end

    new_state = state_of(new_rec.rec.pins != '0, new_rec.rec.refs != '0, new_rec.rec.tree);

    // a page leaving for the free list gets a new generation
    if (new_state == PS_FREE && old_state != PS_FREE) begin
      new_rec.rec.gen = base.rec.gen + GenW'(1);
      new_rec.rec.tree = 1'b0;
      new_rec.rec.filled = 1'b0;
      new_rec.has_parent = 1'b0;
    end
  end

  // stage one: charge pair, in the page's own place or in the table
  always_comb begin
    logic [2:0] free0;
    logic [2:0] free1;
    logic use_bank1;
    logic placed;

    new_charge0 = old_charge0;
    new_charge1 = old_charge1;
    slot_hit = base_rec.charge_valid && base_rec.charge_tenant == s1_q.tenant;
    table_hit = 1'b0;
    charge_full = 1'b0;
    new_pair = 1'b0;
    credit = 1'b0;
    write_set0 = 1'b0;
    write_set1 = 1'b0;
    free0 = '0;
    free1 = '0;
    placed = 1'b0;

    for (int way = 0; way < ChargeWays; way++) begin
      if (!old_charge0[way].valid) begin
        free0 = free0 + 3'd1;
      end
      if (!old_charge1[way].valid) begin
        free1 = free1 + 3'd1;
      end
    end
    use_bank1 = (free1 > free0);

    for (int way = 0; way < ChargeWays; way++) begin
      if (old_charge0[way].valid && old_charge0[way].tenant == s1_q.tenant &&
          old_charge0[way].page == s1_q.page) begin
        table_hit  = 1'b1;
        write_set0 = 1'b1;
        if (s1_q.charge_inc) begin
          new_charge0[way].count = old_charge0[way].count + ChargeCountW'(1);
        end else begin
          new_charge0[way].count = old_charge0[way].count - ChargeCountW'(1);
          if (old_charge0[way].count == ChargeCountW'(1)) begin
            new_charge0[way].valid = 1'b0;
            credit = 1'b1;
          end
        end
      end
      if (old_charge1[way].valid && old_charge1[way].tenant == s1_q.tenant &&
          old_charge1[way].page == s1_q.page) begin
        table_hit  = 1'b1;
        write_set1 = 1'b1;
        if (s1_q.charge_inc) begin
          new_charge1[way].count = old_charge1[way].count + ChargeCountW'(1);
        end else begin
          new_charge1[way].count = old_charge1[way].count - ChargeCountW'(1);
          if (old_charge1[way].count == ChargeCountW'(1)) begin
            new_charge1[way].valid = 1'b0;
            credit = 1'b1;
          end
        end
      end
    end

    // the page's own place is tried first, so an allocated page never needs the table
    if (s1_q.charge_inc && !slot_hit && !table_hit && base_rec.charge_valid) begin
      for (int way = 0; way < ChargeWays; way++) begin
        if (!placed && !use_bank1 && !old_charge0[way].valid) begin
          new_charge0[way].valid = 1'b1;
          new_charge0[way].tenant = s1_q.tenant;
          new_charge0[way].page = s1_q.page;
          new_charge0[way].count = ChargeCountW'(1);
          write_set0 = 1'b1;
          placed = 1'b1;
        end
        if (!placed && use_bank1 && !old_charge1[way].valid) begin
          new_charge1[way].valid = 1'b1;
          new_charge1[way].tenant = s1_q.tenant;
          new_charge1[way].page = s1_q.page;
          new_charge1[way].count = ChargeCountW'(1);
          write_set1 = 1'b1;
          placed = 1'b1;
        end
      end
      charge_full = !placed;
    end
    if (s1_q.charge_inc && !slot_hit && !table_hit) begin
      new_pair = placed || !base_rec.charge_valid;
    end
    if (s1_q.charge_dec && slot_hit && base_rec.charge_count == ChargeCountW'(1)) begin
      credit = 1'b1;
    end

    if (slot_hit || !(s1_q.charge_inc || s1_q.charge_dec)) begin
      write_set0 = 1'b0;
      write_set1 = 1'b0;
    end
    if (!(s1_q.charge_inc || s1_q.charge_dec)) begin
      new_pair = 1'b0;
      credit = 1'b0;
      charge_full = 1'b0;
    end
    charge_hit = slot_hit || table_hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + set_addr_t'(1);
      if (32'(sweep_addr_q) == NumSets - 1) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweeping_o = sweeping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s1_set0_q <= '0;
      s1_set1_q <= '0;
      s2_valid_q <= 1'b0;
      s2_q <= '0;
      s2_write_rec_q <= 1'b0;
      s2_rec_q <= '0;
      s2_write_set0_q <= 1'b0;
      s2_write_set1_q <= 1'b0;
      s2_set0_q <= '0;
      s2_set1_q <= '0;
      s2_charge0_q <= '0;
      s2_charge1_q <= '0;
      s2_ok_q <= 1'b0;
      s2_charge_full_q <= 1'b0;
      s2_new_pair_q <= 1'b0;
      s2_credit_q <= 1'b0;
      s2_transition_q <= 1'b0;
      s2_old_state_q <= PS_FREE;
      s2_new_state_q <= PS_FREE;
      s2_free_push_q <= 1'b0;
      s2_lru_insert_q <= 1'b0;
      s2_lru_head_q <= 1'b0;
      s2_lru_unlink_q <= 1'b0;
      s2_evicted_q <= 1'b0;
      s2_removed_q <= 1'b0;
      s2_evict_has_parent_q <= 1'b0;
      s2_evict_parent_q <= '0;
      w_rec_valid_q <= 1'b0;
      w_rec_page_q <= '0;
      w_rec_q <= '0;
      w_set0_valid_q <= 1'b0;
      w_set0_q <= '0;
      w_charge0_q <= '0;
      w_set1_valid_q <= 1'b0;
      w_set1_q <= '0;
      w_charge1_q <= '0;
      popped_valid_q <= 1'b0;
      popped_page_q <= '0;
      hist_valid_q <= '0;
      hist_page_q <= '0;
      hist_rec_q <= '0;
      alloc_line_valid_q <= '0;
      alloc_line_page_q <= '0;
      s1_skip_q <= 1'b0;
      counts_q.free_pages <= page_count_t'(NumPages);
      counts_q.referenced <= '0;
      counts_q.evictable <= '0;
      counts_q.pinned <= '0;
    end else begin
      // stage zero to one
      s1_valid_q <= uop_valid_i;
      s1_skip_q  <= insert_skip;
      if (uop_valid_i) begin
        s1_q <= uop_i;
        s1_set0_q <= hash0(uop_i.tenant, uop_i.page);
        s1_set1_q <= hash1(uop_i.tenant, uop_i.page);
      end

      // stage one to two
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q <= s1_q;
        // a refused allocation still writes a clean free record, as a fresh page has none
        s2_write_rec_q <= apply || s1_q.alloc;
        s2_rec_q <= apply ? new_rec : base_rec;
        s2_write_set0_q <= apply && write_set0;
        s2_write_set1_q <= apply && write_set1;
        s2_set0_q <= s1_set0_q;
        s2_set1_q <= s1_set1_q;
        s2_charge0_q <= new_charge0;
        s2_charge1_q <= new_charge1;
        s2_ok_q <= apply;
        s2_charge_full_q <= charge_full;
        s2_new_pair_q <= apply && new_pair;
        s2_credit_q <= apply && credit;
        s2_transition_q <= apply && (old_state != new_state);
        s2_old_state_q <= old_state;
        s2_new_state_q <= new_state;
        // an allocation refused for want of a charge entry returns its page
        s2_free_push_q <= (apply && new_state == PS_FREE && old_state != PS_FREE) ||
            (!apply && s1_q.alloc);
        s2_lru_insert_q <= (apply && new_state == PS_EVICTABLE && old_state != PS_EVICTABLE) ||
            evict_relist;
        // an unfilled leaf that a command leaves unreferenced is the next page evicted
        s2_lru_head_q <= apply && new_state == PS_EVICTABLE && old_state != PS_EVICTABLE &&
            s1_q.src != SRC_REL && (s1_q.ref_dec || s1_q.pin_dec) && !filled_now &&
            new_rec.rec.children == '0;
        s2_lru_unlink_q <= apply && old_state == PS_EVICTABLE && new_state != PS_EVICTABLE &&
            !s1_q.evict;
        s2_evicted_q <= apply && s1_q.evict;
        s2_removed_q <= apply && remove_unfilled;
        s2_evict_has_parent_q <= old_rec.has_parent;
        s2_evict_parent_q <= old_rec.parent;
      end

      // written words
      w_rec_valid_q <= s2_valid_q && s2_write_rec_q;
      w_rec_page_q <= s2_q.page;
      w_rec_q <= s2_rec_q;
      w_set0_valid_q <= s2_valid_q && s2_write_set0_q;
      w_set0_q <= s2_set0_q;
      w_charge0_q <= s2_charge0_q;
      w_set1_valid_q <= s2_valid_q && s2_write_set1_q;
      w_set1_q <= s2_set1_q;
      w_charge1_q <= s2_charge1_q;

      hist_valid_q <= {hist_valid_q[HistoryDepth-2:0], w_rec_valid_q};
      hist_page_q <= {hist_page_q[HistoryDepth-2:0], w_rec_page_q};
      hist_rec_q <= {hist_rec_q[HistoryDepth-2:0], w_rec_q};

      alloc_line_valid_q <= {
        alloc_line_valid_q[InsertGap-2:0], uop_valid_i && uop_i.src == SRC_STEP && uop_i.alloc
      };
      alloc_line_page_q <= {alloc_line_page_q[InsertGap-2:0], uop_i.page};

      // popped page
      if (lru_rsp_valid_i && !lru_rsp_i.empty) begin
        popped_valid_q <= 1'b1;
        popped_page_q  <= lru_rsp_i.page;
      end else if (s2_valid_q && s2_q.evict) begin
        popped_valid_q <= 1'b0;
      end else if (s2_valid_q && s2_lru_insert_q && s2_q.page == popped_page_q) begin
        popped_valid_q <= 1'b0;
      end

      // per-state counts move in the cycle of the transition
      if (s2_valid_q && s2_transition_q) begin
        counts_q <= move_count(counts_q, s2_old_state_q, s2_new_state_q);
      end
    end
  end

  function automatic page_counts_t move_count(page_counts_t counts, page_state_e from,
                                              page_state_e to);
    page_counts_t result;
    result = counts;
    unique case (from)
      PS_FREE: result.free_pages = counts.free_pages - page_count_t'(1);
      PS_REFERENCED: result.referenced = counts.referenced - page_count_t'(1);
      PS_EVICTABLE: result.evictable = counts.evictable - page_count_t'(1);
      default: result.pinned = counts.pinned - page_count_t'(1);
    endcase
    unique case (to)
      PS_FREE: result.free_pages = result.free_pages + page_count_t'(1);
      PS_REFERENCED: result.referenced = result.referenced + page_count_t'(1);
      PS_EVICTABLE: result.evictable = result.evictable + page_count_t'(1);
      default: result.pinned = result.pinned + page_count_t'(1);
    endcase
    return result;
  endfunction

  // write stage outputs
  always_comb begin
    logic unlink_hidden;

    unlink_hidden = popped_valid_q && popped_page_q == s2_q.page;
    lru_req_valid_o = s2_valid_q && (s2_q.pop || s2_lru_insert_q ||
        (s2_lru_unlink_q && !unlink_hidden));
    lru_req_o.op = s2_q.pop ? LRU_POP :
        (s2_lru_insert_q ? (s2_lru_head_q ? LRU_INSERT_HEAD : LRU_INSERT) : LRU_UNLINK);
    lru_req_o.page = s2_q.page;

    free_push_o = s2_valid_q && s2_free_push_q;
    free_page_o = s2_q.page;

    node_cmd_push_o = s2_valid_q && s2_ok_q &&
        (s2_q.evict || s2_removed_q || (s2_q.set_filled && s2_rec_q.rec.tree));
    node_cmd_o.op = (s2_q.evict || s2_removed_q) ? NODE_REMOVE : NODE_SET_FILLED;
    node_cmd_o.page = s2_q.page;
    node_cmd_o.loc = s2_rec_q.rec.loc;

    child_push_o = s2_valid_q && s2_ok_q &&
        ((s2_q.insert && s2_q.has_parent) ||
         ((s2_evicted_q || s2_removed_q) && s2_evict_has_parent_q));
    child_inc_o = s2_q.insert;
    child_page_o = s2_q.insert ? s2_q.parent : s2_evict_parent_q;

    step_map_push_o = s2_valid_q && s2_ok_q && (s2_q.src == SRC_STEP) &&
        (s2_q.acquire || s2_q.alloc);
    step_map_o.op = MAP_POST;
    step_map_o.seq = s2_q.seq;
    step_map_o.block = s2_q.block;
    step_map_o.page = s2_q.page;

    evict_done_o = s2_valid_q && s2_q.evict;

    usage_inc_o = s2_valid_q && s2_new_pair_q;
    usage_dec_o = s2_valid_q && s2_credit_q;
    pinned_inc_o = s2_valid_q && s2_ok_q && s2_q.pin_inc;
    pinned_dec_o = s2_valid_q && s2_ok_q && s2_q.pin_dec;
    account_tenant_o = s2_q.tenant;
    lookup_charged_o = s2_valid_q && s2_new_pair_q && (s2_q.src == SRC_STEP);
    lookup_charged_id_o = s2_q.lookup;

    rsp_valid_o = s2_valid_q && (s2_q.src != SRC_NONE);
    rsp_o.src = s2_q.src;
    rsp_o.lookup = s2_q.lookup;
    rsp_o.page = s2_q.page;
    rsp_o.ok = s2_ok_q;
    rsp_o.charge_full = s2_charge_full_q;
    rsp_o.new_pair = s2_new_pair_q;
    rsp_o.rec = s2_rec_q.rec;
  end

  assign page_counts_o = counts_q;

  logic s2_fields_unused;
  assign s2_fields_unused = ^{s2_q.gen, s2_q.alloc, s2_q.fresh, s2_q.ref_inc, s2_q.ref_dec,
                              s2_q.charge_inc, s2_q.charge_dec, s2_q.child_inc, s2_q.child_dec,
                              s2_q.loc, s2_q.has_parent, s2_q.acquire};

  `FK_ASSERT_KNOWN(uop_valid_known, uop_valid_i)
  `FK_ASSERT(no_charge_while_sweeping, sweeping_q |-> !charge_re)
  `FK_ASSERT(
      counts_conserved,
      32'(counts_q.free_pages) + 32'(counts_q.referenced) + 32'(counts_q.evictable) + 32'(counts_q.pinned) == NumPages)
  `FK_ASSERT(evict_only_leaf, s1_valid_q && s1_q.evict && evict_ok |-> old_rec.rec.children == '0)
  `FK_ASSERT(
      free_only_without_children,
      s1_valid_q && apply && new_state == PS_FREE && old_state != PS_FREE |-> new_rec.rec.children == '0)
  `FK_ASSERT(no_ref_underflow, s1_valid_q && apply && s1_q.ref_dec |-> old_rec.rec.refs != '0)
  `FK_ASSERT(no_pin_underflow, s1_valid_q && apply && s1_q.pin_dec |-> old_rec.rec.pins != '0)
  `FK_ASSERT(no_child_underflow,
             s1_valid_q && apply && s1_q.child_dec |-> old_rec.rec.children != '0)
  `FK_ASSERT(release_has_charge, s1_valid_q && s1_q.charge_dec |-> charge_hit)
  // Only a charge operation reads its pair's sets, so slot and table hits of any other operation
  // (a pop above all) compare stale words of other pages and sets.
  `FK_ASSERT(one_charge_place,
             s1_valid_q && (s1_q.charge_inc || s1_q.charge_dec) |-> !(slot_hit && table_hit))
  `FK_ASSERT(allocation_charge_placed, s1_valid_q && s1_q.alloc && s1_q.charge_inc |-> !charge_full)
  `FK_ASSERT(free_page_uncharged,
             s1_valid_q && apply && new_state == PS_FREE |-> !new_rec.charge_valid)
  `FK_ASSERT(alloc_only_free, s1_valid_q && s1_q.alloc |-> s1_q.fresh || state_of(
                              old_rec.rec.pins != '0, old_rec.rec.refs != '0, old_rec.rec.tree
                              ) == PS_FREE)
  `FK_ASSERT(skipped_read_forwarded, s1_valid_q && s1_skip_q |-> s1_hist_hit)
  `FK_ASSERT(removed_unfilled_freed,
             s1_valid_q && apply && remove_unfilled |-> new_state == PS_FREE && !new_rec.rec.filled)
  `FK_ASSERT(
      no_unfilled_leaf_listed_by_release,
      s1_valid_q && apply && new_state == PS_EVICTABLE && s1_q.src == SRC_REL && (s1_q.ref_dec || s1_q.pin_dec) |-> filled_now || new_rec.rec.children != '0)
  `FK_ASSERT(removal_not_evict, s2_valid_q && s2_removed_q |-> !s2_q.evict && !s2_q.insert)
  `FK_ASSERT(one_lru_side_effect, s2_valid_q |-> !(s2_lru_insert_q && s2_lru_unlink_q))

endmodule
