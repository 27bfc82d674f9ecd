// AXI4-Stream checks
module fk_tb_stream_check #(
    parameter int unsigned DataW = 512,
    parameter bit EngineIsManager = 1'b1,
    parameter string Name = "stream"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             tvalid,
    input logic             tready,
    input logic [DataW-1:0] tdata,
    input logic             tlast
);

  property p_hold;
    @(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
        {tdata, tlast}
    );
  endproperty
  hold :
  assert property (p_hold)
  else begin
    fk_tb_pkg::check_failed();
    $error("%s: beat changed or dropped before TREADY", Name);
  end

  known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tvalid) && !$isunknown(tready))
  else begin
    fk_tb_pkg::check_failed();
    $error("%s: TVALID or TREADY unknown", Name);
  end

  if (EngineIsManager) begin : g_manager
    data_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> !$isunknown({tdata, tlast}))
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: beat with unknown data", Name);
    end
    reset_idle :
    assert property (@(posedge clk_i) !rst_ni |-> !tvalid)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: TVALID high in reset", Name);
    end
  end else begin : g_subordinate
    reset_idle :
    assert property (@(posedge clk_i) !rst_ni |-> !tready)
    else begin
      fk_tb_pkg::check_failed();
      $error("%s: TREADY high in reset", Name);
    end
  end

endmodule
