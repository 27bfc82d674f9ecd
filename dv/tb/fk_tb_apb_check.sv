// APB4 and level-output checks
module fk_tb_apb_check #(
    parameter int unsigned NumTenants = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    input logic [NumTenants-1:0] irq,
    input logic                  err_irq,
    input logic [NumTenants-1:0] credit
);

  property p_setup_then_access;
    @(posedge clk_i) disable iff (!rst_ni) psel && !penable |=> psel && penable && $stable(
        {pwrite, paddr, pwdata}
    );
  endproperty
  setup_then_access :
  assert property (p_setup_then_access)
  else begin
    fk_tb_pkg::check_failed();
    $error("apb: setup phase not followed by its access phase");
  end

  property p_access_held;
    @(posedge clk_i) disable iff (!rst_ni) psel && penable && !pready |=> psel && penable && $stable(
        {pwrite, paddr, pwdata}
    );
  endproperty
  access_held :
  assert property (p_access_held)
  else begin
    fk_tb_pkg::check_failed();
    $error("apb: access changed before PREADY");
  end

  response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable |-> !$isunknown(
      pready
  ) && (!pready || !$isunknown(
      {prdata, pslverr}
  )))
  else begin
    fk_tb_pkg::check_failed();
    $error("apb: unknown PREADY, PRDATA or PSLVERR in the access phase");
  end

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !pready && irq == '0 && !err_irq && credit == '0)
  else begin
    fk_tb_pkg::check_failed();
    $error("reset: PREADY, an interrupt or a credit is high in reset");
  end

  levels_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({irq, err_irq, credit}))
  else begin
    fk_tb_pkg::check_failed();
    $error("interrupts or credits unknown out of reset");
  end

endmodule
