module dmt_gate_known (
    input logic clk,
    input logic rst_n,
    input logic result_valid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axis_cmd_tready,
    input logic m_axis_cpl_tvalid,
    input logic irq
);

  logic       reset_seen = 1'b0;
  logic       released = 1'b0;
  int         checked_cycles = 0;
  logic [8:0] controls;

  assign controls = {
    result_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_cmd_tready,
    m_axis_cpl_tvalid,
    irq
  };

  // The netlist starts from X, so checking begins at the first release of
  // rst_n after it has been seen low.
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (rst_n === 1'b1 && reset_seen) begin
      released <= 1'b1;
    end
    if (released) begin
      checked_cycles <= checked_cycles + 1;
    end
  end

  a_controls_known :
  assert property (@(posedge clk) released |-> !$isunknown(controls))
  else $error("control outputs unknown after reset: %b", controls);

  final begin
    if (checked_cycles == 0) begin
      $error("rst_n was never released, so no control output was checked");
    end else begin
      $display("gate: control outputs known on %0d cycles after reset", checked_cycles);
    end
  end

endmodule
