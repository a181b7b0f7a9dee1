// RAM wrapper body of the synthesis build: tiles of ASAP7 register files
//
// We cover DEPTH x WIDTH with 64-bit wide tiles of the 1R1W register-file
// macros: fakeregfile_64x64 up to 64 words, fakeregfile_128x64 up to 128, and
// banks of 128-word tiles beyond that. The last tile's unused bits are tied
// off. Read data follows the wrapper's rule: valid in the cycle after rd_en.
module ojv_ram_macro #(
    parameter WIDTH = 512,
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

  localparam TILE_W = 64;
  localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = TILES * TILE_W;
  localparam ADDR_W = $clog2(DEPTH);

  wire [PAD_W-1:0] wr_data_pad;
  // The last tile's bits above WIDTH are read but not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  assign rd_data = rd_data_pad[WIDTH-1:0];

  genvar tile;
  generate
    if (DEPTH <= 64) begin : g_depth64
      wire [5:0] wr_addr_tile;
      wire [5:0] rd_addr_tile;
      assign wr_addr_tile = {{(6 - ADDR_W) {1'b0}}, wr_addr};
      assign rd_addr_tile = {{(6 - ADDR_W) {1'b0}}, rd_addr};
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        fakeregfile_64x64 u_rf (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_tile),
            .rdata_out(rd_data_pad[tile*TILE_W+:TILE_W]),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_tile),
            .wdata_in (wr_data_pad[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end else if (DEPTH <= 128) begin : g_depth128
      wire [6:0] wr_addr_tile;
      wire [6:0] rd_addr_tile;
      assign wr_addr_tile = {{(7 - ADDR_W) {1'b0}}, wr_addr};
      assign rd_addr_tile = {{(7 - ADDR_W) {1'b0}}, rd_addr};
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        fakeregfile_128x64 u_rf (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_tile),
            .rdata_out(rd_data_pad[tile*TILE_W+:TILE_W]),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_tile),
            .wdata_in (wr_data_pad[tile*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end else begin : g_banks
      localparam BANKS = (DEPTH + 127) / 128;
      localparam BANK_W = ADDR_W - 7;
      wire [BANK_W-1:0] wr_bank;
      wire [BANK_W-1:0] rd_bank;
      wire [PAD_W-1:0] bank_data[0:BANKS-1];
      reg [BANK_W-1:0] rd_bank_reg;
      genvar bank;
      assign wr_bank = wr_addr[ADDR_W-1:7];
      assign rd_bank = rd_addr[ADDR_W-1:7];

      // Bank of the last read, so the output holds until the next read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank_reg <= rd_bank;
        end
      end
      assign rd_data_pad = bank_data[rd_bank_reg];

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
          fakeregfile_128x64 u_rf (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (rd_bank == bank)),
              .raddr_in (rd_addr[6:0]),
              .rdata_out(bank_data[bank][tile*TILE_W+:TILE_W]),
              .wen_in   (wr_en && (wr_bank == bank)),
              .waddr_in (wr_addr[6:0]),
              .wdata_in (wr_data_pad[tile*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end
      end
    end
  endgenerate

endmodule
