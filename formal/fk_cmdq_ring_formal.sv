`include "fk_assert.svh"

// The ring counters of fk_cmdq for tenants 0 and 1 of the small build, with the events that
// fk_cmdq can make: a command is fetched, lands or fails, starts, reaches the completion write
// stage (held while its ring is held), gets its write response, and a held completion is
// replayed. The host writes any ring register of either tenant, with ring sizes of 4 or 8.
module fk_cmdq_ring_formal
  import fk_pkg::*;
#(
    localparam build_e Build = BUILD_SMALL,
    localparam int unsigned NumTenants = num_tenants(Build),
    localparam int unsigned TenantIdxW = $clog2(NumTenants),
    localparam int unsigned IdxW = 12,
    localparam int unsigned BaseW = HostAddrW - 6,
    localparam int unsigned QueueW = 2,
    localparam int unsigned Active = 2,
    localparam int unsigned BResponses = 8
) (
    input logic                clk_i,
    input logic                reset_request_i,
    input logic                reg_valid_i,
    input logic                reg_tenant_i,
    input logic [         6:0] reg_offset_i,
    input logic                reg_write_i,
    input logic [ApbDataW-1:0] reg_wdata_i,
    input logic                fetch_i,
    input logic                fetch_tenant_i,
    input logic                land_i,
    input logic                land_tenant_i,
    input logic                land_error_i,
    input logic                start_i,
    input logic                start_tenant_i,
    input logic                write_i,
    input logic                write_tenant_i,
    input logic                b_i,
    input logic                b_tenant_i,
    input logic                b_error_i,
    input logic                replay_i,
    input logic                replay_tenant_i
);

  typedef logic [7:0] count_t;

  logic rst_ni;
  logic started_q = 1'b0;

  // the first cycle is always in reset, later resets come at any time
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assign rst_ni = started_q && !reset_request_i;

  // commands of each tenant in each step
  count_t reading_q[Active];
  count_t queued_q[Active];
  count_t to_write_q[Active];
  count_t awaiting_b_q[Active];
  count_t held_q[Active];
  count_t held_written_q[Active];
  count_t b_total;
  logic [Active-1:0] setup;

  logic [NumTenants-1:0] can_fetch;
  logic [NumTenants-1:0] fault;
  logic [NumTenants-1:0] hold;

  // ring register requests: tenants 0 and 1, sizes of 4 or 8
  ring_reg_req_t reg_req;

  always_comb begin
    reg_req = '0;
    reg_req.tenant = tenant_t'(reg_tenant_i);
    reg_req.offset = reg_offset_i;
    reg_req.write = reg_write_i;
    reg_req.wdata = reg_wdata_i;
    if (reg_offset_i == TenRingSize) begin
      reg_req.wdata[3:0] = reg_wdata_i[0] ? 4'd3 : 4'd2;
    end
  end

  // events, each only when fk_cmdq can make it
  logic fetch;
  logic land_ok;
  logic land_fault;
  logic land_drop;
  logic start;
  logic cpl_hold;
  logic cpl_alloc;
  logic b_done;
  logic replay;

  assign b_total = awaiting_b_q[0] + awaiting_b_q[1];
  assign fetch = fetch_i && can_fetch[fetch_tenant_i];
  assign land_ok = land_i && reading_q[land_tenant_i] != '0 && !fault[land_tenant_i] && !land_error_i;
  assign land_fault = land_i && reading_q[land_tenant_i] != '0 && !fault[land_tenant_i] && land_error_i;
  assign land_drop = land_i && reading_q[land_tenant_i] != '0 && fault[land_tenant_i];
  assign start = start_i && queued_q[start_tenant_i] != '0;
  assign cpl_hold = write_i && to_write_q[write_tenant_i] != '0 && hold[write_tenant_i];
  assign cpl_alloc = write_i && to_write_q[write_tenant_i] != '0 && !hold[write_tenant_i] &&
      (32'(b_total) < BResponses);
  assign b_done = b_i && awaiting_b_q[b_tenant_i] != '0;
  assign replay = replay_i && held_q[replay_tenant_i] != '0 && !hold[replay_tenant_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Active; t++) begin
        reading_q[t] <= '0;
        queued_q[t] <= '0;
        to_write_q[t] <= '0;
        awaiting_b_q[t] <= '0;
        held_q[t] <= '0;
        held_written_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < Active; t++) begin
        reading_q[t] <= reading_q[t] + count_t'(fetch && fetch_tenant_i == 1'(t)) -
            count_t'((land_ok || land_fault || land_drop) && land_tenant_i == 1'(t));
        queued_q[t] <= queued_q[t] + count_t'(land_ok && land_tenant_i == 1'(t)) -
            count_t'(start && start_tenant_i == 1'(t));
        to_write_q[t] <= to_write_q[t] + count_t'(start && start_tenant_i == 1'(t)) +
            count_t'(replay && replay_tenant_i == 1'(t)) -
            count_t'((cpl_hold || cpl_alloc) && write_tenant_i == 1'(t));
        awaiting_b_q[t] <= awaiting_b_q[t] + count_t'(cpl_alloc && write_tenant_i == 1'(t)) -
            count_t'(b_done && b_tenant_i == 1'(t));
        // a new ring size frees every slot, so the held completions written before it will
        // take new ones
        held_q[t] <= held_q[t] + count_t'(cpl_hold && write_tenant_i == 1'(t)) -
            count_t'(replay && replay_tenant_i == 1'(t)) + (setup[t] ? held_written_q[t] : '0);
        held_written_q[t] <= (setup[t] ? '0 : held_written_q[t]) +
            count_t'(b_done && b_tenant_i == 1'(t) && (b_error_i || hold[t]));
      end
    end
  end

  logic ring_rsp_valid;
  ring_reg_rsp_t ring_rsp;
  logic [NumTenants-1:0] irq;
  logic [NumTenants-1:0][BaseW-1:0] sq_base;
  logic [NumTenants-1:0][BaseW-1:0] cq_base;
  logic [NumTenants-1:0][IdxW-1:0] cq_alloc;
  logic [NumTenants-1:0] phase;
  logic [NumTenants-1:0][IdxW-1:0] fetch_index;
  logic [NumTenants-1:0][QueueW-1:0] land_slot;
  logic [NumTenants-1:0][QueueW-1:0] start_slot;
  logic [NumTenants-1:0] pending;
  logic [NumTenants-1:0] held;

  fk_cmdq_ring #(
      .Build(Build),
      .IdxW (IdxW)
  ) dut (
      .clk_i,
      .rst_ni,
      .ring_reg_valid_i    (reg_valid_i),
      .ring_reg_i          (reg_req),
      .ring_reg_rsp_valid_o(ring_rsp_valid),
      .ring_reg_rsp_o      (ring_rsp),
      .irq_o               (irq),
      .teardown_mask_i     ('0),
      .fetch_issue_i       (fetch),
      .fetch_tenant_i      (TenantIdxW'(fetch_tenant_i)),
      .land_ok_i           (land_ok),
      .land_fault_i        (land_fault),
      .land_drop_i         (land_drop),
      .land_tenant_i       (TenantIdxW'(land_tenant_i)),
      .disp_done_i         (start),
      .disp_tenant_i       (TenantIdxW'(start_tenant_i)),
      .cpl_hold_i          (cpl_hold),
      .cpl_alloc_i         (cpl_alloc),
      .cpl_tenant_i        (TenantIdxW'(write_tenant_i)),
      .replay_i            (replay),
      .replay_tenant_i     (TenantIdxW'(replay_tenant_i)),
      .b_done_i            (b_done),
      .b_error_i           (b_error_i),
      .b_tenant_i          (TenantIdxW'(b_tenant_i)),
      .sq_base_o           (sq_base),
      .cq_base_o           (cq_base),
      .cq_alloc_o          (cq_alloc),
      .phase_o             (phase),
      .fault_o             (fault),
      .can_fetch_o         (can_fetch),
      .fetch_index_o       (fetch_index),
      .land_slot_o         (land_slot),
      .start_slot_o        (start_slot),
      .pending_o           (pending),
      .hold_o              (hold),
      .held_o              (held)
  );

  // The counters of the ring against the commands of each step, which makes the properties of
  // the bound checker inductive. The other tenants keep their reset state.
  logic [Active-1:0] reading_match;
  logic [Active-1:0] held_match;
  logic [Active-1:0] inflight_match;
  logic [Active-1:0] used_match;
  logic [Active-1:0] ring_state_ok;
  logic [NumTenants-1:0] others_idle;

  always_comb begin
    for (int t = 0; t < Active; t++) begin
      setup[t] = dut.reg_write && !dut.reg_error && dut.size_write &&
          (dut.reg_tenant == TenantIdxW'(t));
      reading_match[t] = (32'(dut.reading_q[t]) == 32'(reading_q[t])) &&
          (32'(dut.queued_q[t]) == 32'(queued_q[t]));
      held_match[t] = 32'(dut.held_q[t]) == 32'(held_q[t]) + 32'(held_written_q[t]);
      inflight_match[t] = 32'(dut.inflight_q[t]) == 32'(reading_q[t]) + 32'(queued_q[t]) +
          32'(to_write_q[t]) + 32'(awaiting_b_q[t]);
      used_match[t] = 32'(dut.used_q[t]) == 32'(reading_q[t]) + 32'(queued_q[t]) +
          32'(to_write_q[t]) + 32'(held_q[t]) + 32'(dut.u_slots.written_q[t]);
      ring_state_ok[t] = (32'(held_written_q[t]) + 32'(awaiting_b_q[t]) <= BResponses) &&
          (held_written_q[t] == '0 || dut.hold_q[t]) &&
          (32'(dut.used_q[t]) < (32'(1) << dut.size_q[t])) &&
          (dut.size_q[t] == 4'd2 || dut.size_q[t] == 4'd3) &&
          (!dut.hold_q[t] || dut.fault_q[t]);
    end
    for (int t = 0; t < NumTenants; t++) begin
      others_idle[t] = (t < Active) ||
          (dut.size_q[t] == 4'd2 && dut.cq_alloc_q[t] == '0 && dut.cq_head_q[t] == '0 &&
           dut.phase_q[t] && dut.u_slots.allocs_q[t] == '0 && dut.u_slots.written_q[t] == '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (&reading_match);
      assert (&held_match);
      assert (&inflight_match);
      assert (&used_match);
      assert (&ring_state_ok);
      assert (&others_idle);
    end
  end

  // a ring wraps and its host consumes entries on both sides of the wrap
  logic [Active-1:0] wrapped;

  always_comb begin
    for (int t = 0; t < Active; t++) begin
      wrapped[t] = !phase[t] && dut.cq_head_q[t] != '0 && dut.size_q[t] == 4'd2;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (wrapped[0] && cpl_alloc && !write_tenant_i);
      cover (wrapped[0] && wrapped[1]);
    end
  end

endmodule
