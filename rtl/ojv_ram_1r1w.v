// One-read one-write RAM wrapper
//
// Simulation and small arrays use the behavioural model below: synchronous
// read, data valid the cycle after rd_en and held until the next read. A read
// of the address being written in the same cycle returns an undefined value,
// so no user may depend on it, and read data is only used in the cycle after
// rd_en. The synthesis build (ojv_lsu_syn.f) defines OJV_SYNTH_MACROS and maps
// arrays of more than 4,096 bits to ASAP7 register files through
// ojv_ram_macro.
module ojv_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

`ifdef OJV_SYNTH_MACROS
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro
      ojv_ram_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
      assign rd_data = rd_data_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
