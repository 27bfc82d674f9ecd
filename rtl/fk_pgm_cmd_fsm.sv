`include "fk_assert.svh"

module fk_pgm_cmd_fsm
  import fk_pkg::*;
  import fk_pgm_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTenants = num_tenants(Build),
    parameter int unsigned NumSeqs = num_seqs(Build),
    localparam int unsigned BlockCountW = BlockW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // commands
    input  logic     cmd_valid_i,
    input  cmd_req_t cmd_i,
    output logic     cmd_ready_o,
    output logic     cmd_accept_o,
    input  logic     cpl_space_i,
    input  logic     cpl_ok_i,

    // teardown
    input  logic                     teardown_valid_i,
    output logic                     teardown_ready_o,
    input  tenant_t                  teardown_tenant_i,
    output logic                     teardown_done_o,
    input  logic    [NumTenants-1:0] lookup_busy_i,
    input  logic    [NumTenants-1:0] parked_i,
    input  logic                     release_busy_i,
    input  logic                     abortable_i,
    output logic                     abort_o,

    // sequence record and decode of the accepted command
    input logic         [    NumSeqs-1:0] seq_valid_i,
    input tenant_t      [    NumSeqs-1:0] seq_owner_i,
    input len_t                           rec_committed_i,
    input len_t                           rec_spec_i,
    input len_t                           rec_pinned_i,
    input logic         [SpecEntries-1:0] rec_entry_valid_i,
    input spec_entry_t  [SpecEntries-1:0] rec_payload_i,
    input status_e                        decode_status_i,
    input decode_step_e                   decode_step_i,
    input logic         [BlockCountW-1:0] decode_need_i,
    input len_t                           decode_new_len_i,
    input logic                           quota_ok_i,
    input logic                           pool_ok_i,

    // tenant limits and settled counters for the reservation check
    input domain_t     tenant_domain_i,
    input page_count_t tenant_quota_i,
    input page_count_t tenant_reserve_i,
    input page_count_t tenant_pin_budget_i,
    input page_count_t acct_used_i,
    input page_count_t acct_pinned_i,
    input logic        acct_settled_i,

    // lookup ends and command charges
    input  logic lookup_take_i,
    input  logic charge_i,
    output logic reserve_take_o,
    output logic finish_o,

    // block walker and speculation engine
    input logic    walk_done_i,
    input logic    walk_map_error_i,
    input logic    spec_done_i,
    input status_e spec_status_i,
    input logic    spec_copy_needed_i,
    input logic    spec_fence_passed_i,
    input logic    fence_busy_i,

    // decoded state
    output logic reread_o,
    output logic walking_o,
    output logic probing_o,
    output logic speculating_o,
    output logic walk_start_o,
    output logic spec_start_o,
    output logic park_o,
    output logic fence_o,
    output logic checking_o,

    // working values of the running command
    output cmd_req_t                      cmd_o,
    output status_e                       status_o,
    output logic                          teardown_o,
    output tenant_t                       teardown_tenant_o,
    output len_t                          len_o,
    output len_t                          committed_o,
    output len_t                          pinned_o,
    output len_t                          new_len_o,
    output logic        [BlockCountW-1:0] need_o,
    output logic        [BlockCountW-1:0] resv_o,
    output domain_t                       domain_o,
    output spec_entry_t [SpecEntries-1:0] spec_o,
    output logic        [SpecEntries-1:0] spec_valid_o,
    output logic                          engine_ran_o,
    output hold_t                         hold_o,
    output logic                          page_hold_o,
    output page_count_t                   quota_o,
    output page_count_t                   reserve_o,
    output page_count_t                   used_o
);

  localparam int unsigned SeqIdxW = $clog2(NumSeqs);
  localparam int unsigned TenantIdxW = $clog2(NumTenants);

  typedef logic [BlockCountW-1:0] block_count_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_DECODE,
    S_DECODE_TEARDOWN,
    S_RESERVE,
    S_RESERVE_CHECK,
    S_PARK,
    S_FENCE,
    S_FENCE_WAIT,
    S_WALK,
    S_PROBE,
    S_SPEC,
    S_FINISH,
    S_TD_ABORT,
    S_TD_SCAN,
    S_TD_DONE
  } state_e;

  state_e state_q;
  state_e ret_q;
  cmd_req_t cmd_q;
  status_e status_q;
  logic teardown_q;
  tenant_t teardown_tenant_q;
  seq_t scan_q;
  logic td_pending_q;
  tenant_t td_pending_tenant_q;
  logic td_wait_q;
  logic td_scan_go;

  len_t len_q;
  len_t committed_q;
  len_t pinned_q;
  len_t new_len_q;
  block_count_t need_q;
  block_count_t resv_q;
  domain_t domain_q;
  spec_entry_t [SpecEntries-1:0] spec_q;
  logic [SpecEntries-1:0] spec_valid_q;
  logic engine_ran_q;
  logic engine_start_q;
  hold_t hold_q;
  logic page_hold_q;
  page_count_t quota_q;
  page_count_t reserve_q;
  page_count_t used_q;

  logic reserve_take;
  logic finish_go;
  logic park_abort;

  // A teardown request is parked in a register, so no ready depends on another valid. No command
  // of a tenant with a parked PREFIX is offered, because fk_cmdq honours the hold.
  assign cmd_ready_o = (state_q == S_IDLE) && !td_pending_q && cpl_space_i && !td_scan_go;
  assign teardown_ready_o = !td_pending_q && !td_wait_q;
  assign cmd_accept_o = (state_q == S_IDLE) && cmd_valid_i && cmd_ready_o;

  // other tenants' commands run while the torn-down tenant's lookups walk to their ends
  assign td_scan_go = td_wait_q && !lookup_busy_i[teardown_tenant_q[TenantIdxW-1:0]] &&
      !parked_i[teardown_tenant_q[TenantIdxW-1:0]] && !release_busy_i;

  assign reserve_take = (state_q == S_RESERVE_CHECK) && !lookup_take_i &&
      (cmd_q.opcode != OP_PIN) && quota_ok_i && pool_ok_i;
  assign finish_go = (state_q == S_FINISH) && !lookup_take_i && (teardown_q || cpl_ok_i);
  assign park_abort = (state_q == S_TD_ABORT) && abortable_i && cpl_ok_i;

  // decoded state
  assign reread_o = (state_q == S_DECODE_TEARDOWN);
  assign walking_o = (state_q == S_WALK);
  assign probing_o = (state_q == S_PROBE);
  assign speculating_o = (state_q == S_SPEC);
  assign walk_start_o = engine_start_q && (state_q == S_WALK);
  assign spec_start_o = engine_start_q && (state_q == S_SPEC || state_q == S_PROBE);
  assign park_o = (state_q == S_PARK);
  assign fence_o = (state_q == S_FENCE);
  assign checking_o = (state_q != S_IDLE) && !teardown_q && (cmd_q.opcode == OP_PREFIX);
  assign teardown_done_o = (state_q == S_TD_DONE);

  assign reserve_take_o = reserve_take;
  assign finish_o = finish_go;
  assign abort_o = park_abort;

  // working values
  assign cmd_o = cmd_q;
  assign status_o = status_q;
  assign teardown_o = teardown_q;
  assign teardown_tenant_o = teardown_tenant_q;
  assign len_o = len_q;
  assign committed_o = committed_q;
  assign pinned_o = pinned_q;
  assign new_len_o = new_len_q;
  assign need_o = need_q;
  assign resv_o = resv_q;
  assign domain_o = domain_q;
  assign spec_o = spec_q;
  assign spec_valid_o = spec_valid_q;
  assign engine_ran_o = engine_ran_q;
  assign hold_o = hold_q;
  assign page_hold_o = page_hold_q;
  assign quota_o = quota_q;
  assign reserve_o = reserve_q;
  assign used_o = used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      ret_q <= S_IDLE;
      cmd_q <= '0;
      status_q <= ST_OK;
      teardown_q <= 1'b0;
      teardown_tenant_q <= '0;
      scan_q <= '0;
      td_pending_q <= 1'b0;
      td_pending_tenant_q <= '0;
      td_wait_q <= 1'b0;
      len_q <= '0;
      committed_q <= '0;
      pinned_q <= '0;
      new_len_q <= '0;
      need_q <= '0;
      resv_q <= '0;
      domain_q <= '0;
      spec_q <= '0;
      spec_valid_q <= '0;
      engine_ran_q <= 1'b0;
      engine_start_q <= 1'b0;
      hold_q <= '0;
      page_hold_q <= 1'b0;
      quota_q <= '0;
      reserve_q <= '0;
      used_q <= '0;
    end else begin
      engine_start_q <= 1'b0;

      // command charges consume the command's reservation
      if (charge_i && resv_q != '0) begin
        resv_q <= resv_q - block_count_t'(1);
      end

      if (teardown_valid_i && teardown_ready_o) begin
        td_pending_q <= 1'b1;
        td_pending_tenant_q <= teardown_tenant_i;
      end

      unique case (state_q)
        S_IDLE: begin
          if (td_scan_go) begin
            teardown_q <= 1'b1;
            scan_q <= '0;
            state_q <= S_TD_SCAN;
          end else if (td_pending_q) begin
            td_pending_q <= 1'b0;
            td_wait_q <= 1'b1;
            teardown_tenant_q <= td_pending_tenant_q;
            state_q <= S_TD_ABORT;
          end else if (cmd_valid_i && cmd_ready_o) begin
            cmd_q <= cmd_i;
            status_q <= ST_OK;
            engine_ran_q <= 1'b0;
            resv_q <= '0;
            need_q <= '0;
            state_q <= S_DECODE;
          end
        end

        S_DECODE_TEARDOWN: begin
          state_q <= S_DECODE;
        end

        S_DECODE: begin
          // lengths of the sequence and its payload, read at acceptance
          len_q <= rec_spec_i;
          committed_q <= rec_committed_i;
          pinned_q <= rec_pinned_i;
          spec_q <= rec_payload_i;
          spec_valid_q <= rec_entry_valid_i;
          status_q <= decode_status_i;
          need_q <= decode_need_i;
          new_len_q <= decode_new_len_i;
          unique case (decode_step_i)
            DECODE_RESERVE_PREFIX: begin
              ret_q   <= S_PARK;
              state_q <= S_RESERVE;
            end
            DECODE_PROBE: begin
              engine_start_q <= 1'b1;
              state_q <= S_PROBE;
            end
            DECODE_FENCE_SPEC: begin
              ret_q   <= S_SPEC;
              state_q <= S_FENCE;
            end
            DECODE_FENCE_WALK: begin
              ret_q   <= S_WALK;
              state_q <= S_FENCE;
            end
            DECODE_RESERVE_WALK: begin
              ret_q   <= S_WALK;
              state_q <= S_RESERVE;
            end
            DECODE_WALK: begin
              engine_start_q <= 1'b1;
              engine_ran_q <= 1'b1;
              state_q <= S_WALK;
            end
            default: state_q <= S_FINISH;
          endcase
        end

        // settled counters, then one check for the whole command
        S_RESERVE: begin
          domain_q <= tenant_domain_i;
          quota_q <= tenant_quota_i;
          reserve_q <= tenant_reserve_i;
          used_q <= acct_used_i;
          if (cmd_q.opcode == OP_PIN) begin
            quota_q <= tenant_pin_budget_i;
            used_q  <= acct_pinned_i;
          end
          if (acct_settled_i) begin
            state_q <= S_RESERVE_CHECK;
          end
        end

        // a lookup end changes the counters, so they are read again
        S_RESERVE_CHECK: begin
          if (lookup_take_i) begin
            state_q <= S_RESERVE;
          end else if (cmd_q.opcode == OP_PIN) begin
            if (quota_ok_i) begin
              engine_start_q <= 1'b1;
              engine_ran_q <= 1'b1;
              state_q <= ret_q;
            end else begin
              status_q <= ST_PIN_BUDGET;
              state_q  <= S_FINISH;
            end
          end else if (!quota_ok_i) begin
            status_q <= ST_QUOTA;
            state_q  <= S_FINISH;
          end else if (!reserve_take) begin
            status_q <= ST_NO_SPACE;
            state_q  <= S_FINISH;
          end else begin
            resv_q <= need_q;
            engine_start_q <= (ret_q != S_PARK);
            engine_ran_q <= (ret_q != S_PARK);
            state_q <= ret_q;
          end
        end

        // the reservation goes with the parked PREFIX
        S_PARK: begin
          resv_q  <= '0;
          state_q <= S_IDLE;
        end

        // fence: no job slot and no write outstanding on the sequence; checks then see the hold
        S_FENCE: begin
          state_q <= S_FENCE_WAIT;
        end

        S_FENCE_WAIT: begin
          if (fence_busy_i) begin
            state_q <= S_FENCE;
          end else begin
            engine_start_q <= 1'b1;
            engine_ran_q <= 1'b1;
            hold_q.valid <= 1'b1;
            hold_q.seq <= cmd_q.seq;
            hold_q.len <= new_len_q;
            hold_q.kind <= (cmd_q.opcode == OP_FREE) ? HOLD_FREE :
                (cmd_q.opcode == OP_COMMIT) ? HOLD_COMMIT : HOLD_FORK;
            page_hold_q <= (cmd_q.opcode == OP_COMMIT);
            state_q <= ret_q;
          end
        end

        S_WALK: begin
          if (walk_done_i) begin
            if (walk_map_error_i) begin
              status_q <= ST_MEM_ERROR;
            end
            state_q <= S_FINISH;
          end
        end

        // the copy of a shared last page is charged only when it will be made
        S_PROBE: begin
          if (spec_done_i) begin
            if (spec_status_i != ST_OK) begin
              status_q <= spec_status_i;
              state_q  <= S_FINISH;
            end else begin
              need_q  <= need_q + block_count_t'(spec_copy_needed_i);
              ret_q   <= S_SPEC;
              state_q <= S_RESERVE;
            end
          end
        end

        // a copying APPEND holds the page requests of its sequence from its fence on
        S_SPEC: begin
          if (spec_fence_passed_i) begin
            page_hold_q <= 1'b1;
          end
          if (spec_done_i) begin
            status_q <= spec_status_i;
            state_q  <= S_FINISH;
          end
        end

        S_FINISH: begin
          if (finish_go) begin
            resv_q <= '0;
            hold_q <= '0;
            page_hold_q <= 1'b0;
            state_q <= teardown_q ? S_TD_SCAN : S_IDLE;
            if (teardown_q) begin
              scan_q <= scan_q + seq_t'(1);
            end
          end
        end

        // teardown: end a parked PREFIX, and free the sequences once the tenant's lookups end
        S_TD_ABORT: begin
          if (park_abort || !parked_i[teardown_tenant_q[TenantIdxW-1:0]]) begin
            state_q <= S_IDLE;
          end
        end

        S_TD_SCAN: begin
          if (32'(scan_q) >= NumSeqs) begin
            state_q <= S_TD_DONE;
          end else if (seq_valid_i[scan_q[SeqIdxW-1:0]] &&
                       seq_owner_i[scan_q[SeqIdxW-1:0]] == teardown_tenant_q) begin
            cmd_q <= '0;
            cmd_q.opcode <= OP_FREE;
            cmd_q.seq <= scan_q;
            cmd_q.tenant <= teardown_tenant_q;
            status_q <= ST_OK;
            engine_ran_q <= 1'b0;
            state_q <= S_DECODE_TEARDOWN;
          end else begin
            scan_q <= scan_q + seq_t'(1);
            if (32'(scan_q) == NumSeqs - 1) begin
              state_q <= S_TD_DONE;
            end
          end
        end

        S_TD_DONE: begin
          teardown_q <= 1'b0;
          td_wait_q <= 1'b0;
          state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  `FK_ASSERT_HANDSHAKE(teardown_handshake, teardown_valid_i, teardown_ready_o, teardown_tenant_i)
  `FK_ASSERT(page_hold_after_fence, $rose(page_hold_q) |-> $past(fence_busy_i) == 1'b0)

endmodule
