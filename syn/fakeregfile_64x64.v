// Simulation model of the ASAP7 64x64 register file, written from its Liberty pins
//
// The platform's own Verilog for these macros has a single address port and
// does not match the Liberty and LEF views, so the synthesis build is
// simulated and linted with these models instead. Reads are synchronous on
// rclk when ren_in is high; writes honour the per-bit mask.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem_reg[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_reg[raddr_in];
    end
  end

endmodule
