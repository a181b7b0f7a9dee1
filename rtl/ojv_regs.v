// APB registers, imprecise error log and interrupt
//
// We decode the APB address in the setup phase and register the read data and
// the error flag, so the access phase completes with no wait state and no
// path from paddr to prdata. Imprecise write errors enter a four-entry log;
// one that finds the log full is dropped and counted as an overflow.
`include "ojv_defs.vh"

module ojv_regs #(
    parameter VLEN     = 512,
    parameter NUM_RIDS = 64,
    parameter NUM_WIDS = 32,
    parameter PA_W     = 48
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    // No register has writable bits above bit 15
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Error reports
    input wire                             wtrk_err_valid,
    input wire [                      3:0] wtrk_err_cause,
    input wire [PA_W-$clog2(VLEN / 8)-1:0] wtrk_err_line,
    input wire                             wtrk_err_id_valid,
    input wire [                      5:0] wtrk_err_id,
    input wire                             asm_err_valid,
    input wire [                      3:0] asm_err_cause,
    input wire [PA_W-$clog2(VLEN / 8)-1:0] asm_err_line,
    input wire                             asm_err_id_valid,
    input wire [                      5:0] asm_err_id,
    input wire                             agu_err_valid,
    input wire [                      3:0] agu_err_cause,
    input wire [PA_W-$clog2(VLEN / 8)-1:0] agu_err_line,
    input wire                             agu_err_id_valid,
    input wire [                      5:0] agu_err_id,
    input wire                             wb_err_valid,
    input wire [                      3:0] wb_err_cause,
    input wire [PA_W-$clog2(VLEN / 8)-1:0] wb_err_line,
    input wire                             wb_err_id_valid,
    input wire [                      5:0] wb_err_id,

    // Corrected errors per cycle
    input wire [3:0] ce_rb_count,
    input wire [3:0] ce_sd_count,
    input wire [3:0] ce_oi_count,

    output wire [15:0] rd_wdog_limit,
    output wire [15:0] wr_wdog_limit,
    output wire        irq
);

  localparam LINE_OFF = $clog2(VLEN / 8);
  localparam LINE_W = PA_W - LINE_OFF;
  localparam LOG_W = 4 + LINE_W;
  localparam LOG_DEPTH = 4;
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam NUM_CE = 3;

  // Register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CONFIG = 12'h004;
  localparam [11:0] ADDR_RD_WDOG = 12'h008;
  localparam [11:0] ADDR_WR_WDOG = 12'h00C;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam [11:0] ADDR_CE_RB = 12'h020;
  localparam [11:0] ADDR_CE_SD = 12'h024;
  localparam [11:0] ADDR_CE_OI = 12'h028;
  localparam [11:0] ADDR_ELOG_STATUS = 12'h030;
  localparam [11:0] ADDR_ELOG_CAUSE = 12'h034;
  localparam [11:0] ADDR_ELOG_ADDR_LO = 12'h038;
  localparam [11:0] ADDR_ELOG_ADDR_HI = 12'h03C;
  localparam [11:0] ADDR_ELOG_POP = 12'h040;

  localparam [31:0] ID_VALUE = 32'h4F4A_5601;
  localparam [15:0] WDOG_RESET = 16'h1000;
  localparam [15:0] CONFIG_VLEN = VLEN;
  localparam [7:0] CONFIG_RIDS = NUM_RIDS;
  localparam [7:0] CONFIG_WIDS = NUM_WIDS;

  localparam CE_RB = 0;
  localparam CE_SD = 1;
  localparam CE_OI = 2;

  localparam IRQ_LOGGED = 0;
  localparam IRQ_OVERFLOW = 1;

  reg     [         31:0] rdata_reg;
  reg     [         31:0] rdata_next;
  reg                     slverr_reg;
  reg                     slverr_next;
  reg     [         15:0] rd_wdog_reg;
  reg     [         15:0] rd_wdog_next;
  reg     [         15:0] wr_wdog_reg;
  reg     [         15:0] wr_wdog_next;
  reg     [          1:0] irq_status_reg;
  reg     [          1:0] irq_status_next;
  reg     [          1:0] irq_enable_reg;
  reg     [          1:0] irq_enable_next;
  reg                     overflow_reg;
  reg                     overflow_next;
  reg     [         15:0] ce_reg          [0:NUM_CE-1];
  reg     [         15:0] ce_next         [0:NUM_CE-1];

  wire                    setup;
  wire                    write;
  wire                    log_ready;
  wire                    log_drop;
  wire                    log_valid;
  wire                    log_pop;
  wire    [    LOG_W-1:0] log_head;
  wire    [LOG_CNT_W-1:0] log_count;
  wire    [          3:0] elog_cause;
  wire    [     PA_W-1:0] elog_pa;
  wire    [         31:0] elog_addr_lo;
  wire    [         31:0] elog_addr_hi;

  integer                 i;

  // Only the write tracker is logged until the other sources are appended
  wire                    werr_valid;
  wire    [          3:0] werr_cause;
  wire    [   LINE_W-1:0] werr_line;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    pending_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign werr_valid = wtrk_err_valid;
  assign werr_cause = wtrk_err_cause;
  assign werr_line = wtrk_err_line;
  assign pending_unused = ^{wtrk_err_id_valid, wtrk_err_id, asm_err_valid, asm_err_cause, asm_err_line,
                            asm_err_id_valid, asm_err_id, agu_err_valid, agu_err_cause, agu_err_line,
                            agu_err_id_valid, agu_err_id, wb_err_valid, wb_err_cause, wb_err_line,
                            wb_err_id_valid, wb_err_id, ce_rb_count, ce_sd_count, ce_oi_count};

  assign setup = s_apb_psel && !s_apb_penable;
  assign write = s_apb_psel && s_apb_penable && s_apb_pwrite;

  // Error log
  ojv_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(werr_valid),
      .s_ready(log_ready),
      .s_data ({werr_cause, werr_line}),
      .m_valid(log_valid),
      .m_ready(log_pop),
      .m_data (log_head),
      .count  (log_count)
  );

  assign log_drop = werr_valid && !log_ready;
  assign log_pop = write && (s_apb_paddr == ADDR_ELOG_POP);

  // The log's fields read as zero while it is empty
  assign elog_cause = log_valid ? log_head[LOG_W-1-:4] : 4'd0;
  assign elog_pa = log_valid ? {log_head[LINE_W-1:0], {LINE_OFF{1'b0}}} : {PA_W{1'b0}};
  assign elog_addr_lo = elog_pa[31:0];
  assign elog_addr_hi = {{(64 - PA_W) {1'b0}}, elog_pa[PA_W-1:32]};

  // Read data and slave error, captured in the setup phase. The error flag
  // is cleared again after its access phase.
  always @* begin
    rdata_next  = rdata_reg;
    slverr_next = slverr_reg;
    if (s_apb_psel && s_apb_penable) begin
      slverr_next = 1'b0;
    end
    if (setup) begin
      slverr_next = 1'b0;
      case (s_apb_paddr)
        ADDR_ID:           rdata_next = ID_VALUE;
        ADDR_CONFIG:       rdata_next = {CONFIG_WIDS, CONFIG_RIDS, CONFIG_VLEN};
        ADDR_RD_WDOG:      rdata_next = {16'd0, rd_wdog_reg};
        ADDR_WR_WDOG:      rdata_next = {16'd0, wr_wdog_reg};
        ADDR_IRQ_STATUS:   rdata_next = {30'd0, irq_status_reg};
        ADDR_IRQ_ENABLE:   rdata_next = {30'd0, irq_enable_reg};
        ADDR_CE_RB:        rdata_next = {16'd0, ce_reg[CE_RB]};
        ADDR_CE_SD:        rdata_next = {16'd0, ce_reg[CE_SD]};
        ADDR_CE_OI:        rdata_next = {16'd0, ce_reg[CE_OI]};
        ADDR_ELOG_STATUS:  rdata_next = {23'd0, overflow_reg, {(8 - LOG_CNT_W) {1'b0}}, log_count};
        ADDR_ELOG_CAUSE:   rdata_next = {28'd0, elog_cause};
        ADDR_ELOG_ADDR_LO: rdata_next = elog_addr_lo;
        ADDR_ELOG_ADDR_HI: rdata_next = elog_addr_hi;
        ADDR_ELOG_POP:     rdata_next = 32'd0;
        default: begin
          rdata_next  = 32'd0;
          slverr_next = 1'b1;
        end
      endcase
    end
  end

  // Writable registers
  always @* begin
    rd_wdog_next    = rd_wdog_reg;
    wr_wdog_next    = wr_wdog_reg;
    irq_enable_next = irq_enable_reg;
    irq_status_next = irq_status_reg;
    overflow_next   = overflow_reg;
    for (i = 0; i < NUM_CE; i = i + 1) begin
      ce_next[i] = ce_reg[i];
    end

    if (write) begin
      case (s_apb_paddr)
        ADDR_RD_WDOG:    rd_wdog_next = s_apb_pwdata[15:0];
        ADDR_WR_WDOG:    wr_wdog_next = s_apb_pwdata[15:0];
        ADDR_IRQ_ENABLE: irq_enable_next = s_apb_pwdata[1:0];
        ADDR_IRQ_STATUS: irq_status_next = irq_status_reg & ~s_apb_pwdata[1:0];
        ADDR_CE_RB:      ce_next[CE_RB] = 16'd0;
        ADDR_CE_SD:      ce_next[CE_SD] = 16'd0;
        ADDR_CE_OI:      ce_next[CE_OI] = 16'd0;
        ADDR_ELOG_POP:   if (!log_valid) overflow_next = 1'b0;
        default:         ;
      endcase
    end

    // A new event wins over a clear of its status bit in the same cycle
    if (werr_valid && log_ready) begin
      irq_status_next[IRQ_LOGGED] = 1'b1;
    end
    if (log_drop) begin
      irq_status_next[IRQ_OVERFLOW] = 1'b1;
      overflow_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg      <= 32'd0;
      slverr_reg     <= 1'b0;
      rd_wdog_reg    <= WDOG_RESET;
      wr_wdog_reg    <= WDOG_RESET;
      irq_status_reg <= 2'd0;
      irq_enable_reg <= 2'd0;
      overflow_reg   <= 1'b0;
      for (i = 0; i < NUM_CE; i = i + 1) begin
        ce_reg[i] <= 16'd0;
      end
    end else begin
      rdata_reg      <= rdata_next;
      slverr_reg     <= slverr_next;
      rd_wdog_reg    <= rd_wdog_next;
      wr_wdog_reg    <= wr_wdog_next;
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      overflow_reg   <= overflow_next;
      for (i = 0; i < NUM_CE; i = i + 1) begin
        ce_reg[i] <= ce_next[i];
      end
    end
  end

  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = slverr_reg;

  assign rd_wdog_limit = rd_wdog_reg;
  assign wr_wdog_limit = wr_wdog_reg;
  assign irq           = rst_n & (|(irq_status_reg & irq_enable_reg));

endmodule
