// APB requester for the register map
// Model arithmetic mixes int with narrow port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module ojv_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  import ojv_ref_pkg::*;

  localparam int MAX_WAIT = 16;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
  end

  // Setup phase in the first cycle, access phase until pready, then idle.
  // The setup is driven at the falling edge because a transfer that follows
  // another at once would otherwise assign psel twice in one time step, and
  // this simulator can commit the end-of-transfer psel <= 0 last.
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr);
    int waited = 0;
    @(negedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > MAX_WAIT) fail($sformatf("APB: no pready for address %h", addr));
    end while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    access (0, addr, 0, data, slverr);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    access (1, addr, data, unused, slverr);
  endtask

endmodule
