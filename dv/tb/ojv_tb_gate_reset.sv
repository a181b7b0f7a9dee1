// Reset exit of the synthesized netlist from an all-X start, for Icarus
`timescale 1ns / 1ps
`include "ojv_defs.vh"

module ojv_tb_gate_reset;

  parameter int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 64;
  localparam int VLEN = 512;
  localparam int PA_W = 48;
  localparam int AXI_ID_W = 6;
  localparam int NUM_CONTROLS = 16;

  `include "ojv_tb_gate_dut.svh"

  function automatic string control_name(int index);
    case (index)
      15: return "s_disp_ready";
      14: return "s_fence_ready";
      13: return "m_cpl_valid";
      12: return "m_cpl_vl_valid";
      11: return "m_vrfa_valid";
      10: return "m_vrfb_valid";
      9: return "m_vrfw_valid";
      8: return "m_tlb_valid";
      7: return "m_axi_arvalid";
      6: return "m_axi_rready";
      5: return "m_axi_awvalid";
      4: return "m_axi_wvalid";
      3: return "m_axi_bready";
      2: return "s_apb_pready";
      1: return "s_apb_pslverr";
      default: return "irq";
    endcase
  endfunction

  integer cycle;
  integer bad;
  integer index;

  // Every input is known from time 0, while every flop in the netlist starts
  // at X. Inputs change at the falling edge and outputs are sampled just
  // before the next rising edge.
  initial begin
    idle_inputs();
    m_axi_arready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;

    // Reset
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Control outputs, from the first cycle after reset
    bad   = 0;
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      #0.9;
      for (index = 0; index < NUM_CONTROLS; index = index + 1) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          if (bad < 20)
            $display(
                "cycle %0d after reset: %s is %b", cycle, control_name(index), controls[index]
            );
          bad = bad + 1;
        end
      end
      @(negedge clk);
    end

    if (bad == 0)
      $display(
          "PASS gate_reset: %0d control outputs known in each of %0d cycles after reset",
          NUM_CONTROLS,
          CHECK_CYCLES
      );
    else $display("FAIL gate_reset: %0d unknown control output samples", bad);
    $finish;
  end

endmodule
