// AXI4 manager checks
module fk_tb_axi_check #(
    parameter int unsigned AddrW = 40,
    parameter int unsigned DataW = 512,
    parameter int unsigned IdW = 6,
    parameter bit HasRead = 1'b1,
    parameter bit HasWrite = 1'b1,
    parameter bit ReadyHigh = 1'b0,
    parameter string Name = "axi"
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             arvalid,
    input logic             arready,
    input logic [  IdW-1:0] arid,
    input logic [AddrW-1:0] araddr,
    input logic [      7:0] arlen,
    input logic [      2:0] arsize,
    input logic [      1:0] arburst,
    input logic             rvalid,
    input logic             rready,
    input logic [  IdW-1:0] rid,
    input logic             rlast,

    input logic               awvalid,
    input logic               awready,
    input logic [    IdW-1:0] awid,
    input logic [  AddrW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic               wvalid,
    input logic               wready,
    input logic [  DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic               wlast,
    input logic               bvalid,
    input logic               bready,
    input logic [    IdW-1:0] bid
);

  localparam int unsigned Bytes = DataW / 8;
  localparam logic [2:0] Size = 3'($clog2(Bytes));
  localparam int unsigned MaxBeats = 16;

  function automatic bit burst_ok(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    longint unsigned offset = longint'(addr) & 64'hfff;
    return burst == 2'b01 && size == Size && int'(len) < MaxBeats && (longint'(addr) % Bytes) == 0 &&
           offset + (longint'(len) + 1) * Bytes <= 4096;
  endfunction

  if (HasRead) begin : g_read
    property p_ar_hold;
      @(posedge clk_i) disable iff (!rst_ni) arvalid && !arready |=> arvalid && $stable(
          {arid, araddr, arlen, arsize, arburst}
      );
    endproperty
    ar_hold :
    assert property (p_ar_hold)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AR changed or dropped before ARREADY", Name);
    end
    ar_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(arvalid) && !$isunknown(rready))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: ARVALID or RREADY unknown", Name);
    end
    ar_shape :
    assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> burst_ok(araddr, arlen, arsize, arburst))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AR burst 0x%0h len %0d size %0d type %0d breaks the interface rules", Name, araddr, arlen, arsize,
             arburst);
    end
    ar_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !arvalid && !rready)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: ARVALID or RREADY high in reset", Name);
    end
    if (ReadyHigh) begin : g_rready
      r_ready_high :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> rready)
      else begin
        fk_tb_pkg::check_failed();
        $error("%s: RREADY low after the first cycle out of reset", Name);
      end
    end

    // read data against the addresses issued
    int unsigned rd_id[$];
    int unsigned rd_len[$];
    int unsigned rd_count[$];
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_id.delete();
        rd_len.delete();
        rd_count.delete();
      end else begin
        if (arvalid && arready) begin
          rd_id.push_back(int'(arid));
          rd_len.push_back(int'(arlen));
          rd_count.push_back(0);
        end
        if (rvalid && rready) begin
          automatic int found = -1;
          for (int i = 0; i < rd_id.size(); i++) begin
            if (rd_id[i] == int'(rid)) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            fk_tb_pkg::check_failed();
            $error("%s: read data for ID %0d with no burst outstanding", Name, rid);
          end else begin
            rd_count[found]++;
            if (rlast != (rd_count[found] == rd_len[found] + 1)) begin
              fk_tb_pkg::check_failed();
              $error("%s: RLAST %0d on beat %0d of a %0d-beat burst", Name, rlast, rd_count[found], rd_len[found] + 1);
            end
            if (rlast || rd_count[found] > rd_len[found]) begin
              rd_id.delete(found);
              rd_len.delete(found);
              rd_count.delete(found);
            end
          end
        end
      end
    end
  end

  if (HasWrite) begin : g_write
    property p_aw_hold;
      @(posedge clk_i) disable iff (!rst_ni) awvalid && !awready |=> awvalid && $stable(
          {awid, awaddr, awlen, awsize, awburst}
      );
    endproperty
    aw_hold :
    assert property (p_aw_hold)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AW changed or dropped before AWREADY", Name);
    end
    property p_w_hold;
      @(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
          {wdata, wstrb, wlast}
      );
    endproperty
    w_hold :
    assert property (p_w_hold)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: W changed or dropped before WREADY", Name);
    end
    aw_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        awvalid
    ) && !$isunknown(
        wvalid
    ) && !$isunknown(
        bready
    ))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AWVALID, WVALID or BREADY unknown", Name);
    end
    aw_shape :
    assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> burst_ok(awaddr, awlen, awsize, awburst))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AW burst 0x%0h len %0d size %0d type %0d breaks the interface rules", Name, awaddr, awlen, awsize,
             awburst);
    end
    w_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> !$isunknown({wlast, wstrb}))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: W beat with unknown WLAST or WSTRB", Name);
    end
    aw_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !awvalid && !wvalid && !bready)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: AWVALID, WVALID or BREADY high in reset", Name);
    end
    if (ReadyHigh) begin : g_bready
      b_ready_high :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> bready)
      else begin
        fk_tb_pkg::check_failed();
        $error("%s: BREADY low after the first cycle out of reset", Name);
      end
    end

    // beats of each W burst against the AW lengths, in order
    int unsigned aw_len[$];
    int unsigned w_len[$];
    int unsigned w_beats;
    int unsigned writes_open;
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_len.delete();
        w_len.delete();
        w_beats = 0;
        writes_open = 0;
      end else begin
        if (awvalid && awready) begin
          aw_len.push_back(int'(awlen));
          writes_open++;
        end
        if (wvalid && wready) begin
          w_beats++;
          if (wlast) begin
            w_len.push_back(w_beats - 1);
            w_beats = 0;
          end else if (w_beats > MaxBeats) begin
            fk_tb_pkg::check_failed();
            $error("%s: W burst longer than %0d beats without WLAST", Name, MaxBeats);
            w_beats = 0;
          end
        end
        while (aw_len.size() != 0 && w_len.size() != 0) begin
          automatic int unsigned want = aw_len.pop_front();
          automatic int unsigned got = w_len.pop_front();
          if (want != got) begin
            fk_tb_pkg::check_failed();
            $error("%s: W burst of %0d beats for AWLEN %0d", Name, got + 1, want);
          end
        end
        if (bvalid && bready) begin
          if (writes_open == 0) begin
            fk_tb_pkg::check_failed();
            $error("%s: write response with no write outstanding", Name);
          end else begin
            writes_open--;
          end
        end
      end
    end
  end

endmodule
