// Bound assertions and register model for ojv_regs
`include "ojv_defs.vh"

module ojv_regs_chk #(
    parameter VLEN     = 512,
    parameter NUM_RIDS = 64,
    parameter NUM_WIDS = 32,
    parameter PA_W     = 48
) (
    input wire clk,
    input wire rst_n,

    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,

    input wire                             werr_valid,
    input wire [                      3:0] werr_cause,
    input wire [PA_W-$clog2(VLEN / 8)-1:0] werr_line,

    input wire [15:0] rd_wdog_limit,
    input wire [15:0] wr_wdog_limit,
    input wire        irq,

    // Internal state
    input wire [2:0] log_count,
    input wire       log_ready,
    input wire       log_pop
);

  localparam LINE_OFF = $clog2(VLEN / 8);
  localparam LOG_DEPTH = 4;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite;

  // Reset and APB timing
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);
  assert property (@(posedge clk) disable iff (!rst_n) access |-> s_apb_pready);
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access);

  // Master side of the protocol
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup));
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // Error log FIFO
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) log_ready == (log_count != LOG_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
      log_count == '0 && log_pop |=> log_count == {2'b00, $past(
      werr_valid
  )});
  assert property (@(posedge clk) disable iff (!rst_n)
      log_count == LOG_DEPTH && !log_pop |=> log_count == LOG_DEPTH);

  // Reference model of the map
  typedef struct {
    logic [3:0]  cause;
    logic [47:0] pa;
  } log_ent_t;

  log_ent_t        log_q      [$];
  logic     [15:0] m_rd_wdog;
  logic     [15:0] m_wr_wdog;
  logic     [ 1:0] m_status;
  logic     [ 1:0] m_enable;
  logic            m_overflow;
  logic     [31:0] exp_rdata;
  logic            exp_slverr;

  function automatic bit listed(input [11:0] addr);
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h030,
          12'h034, 12'h038, 12'h03C, 12'h040:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic [31:0] model_read(input [11:0] addr);
    log_ent_t head;
    head.cause = '0;
    head.pa = '0;
    if (log_q.size() > 0) head = log_q[0];
    case (addr)
      12'h000: return 32'h4F4A5601;
      12'h004: return (NUM_WIDS << 24) | (NUM_RIDS << 16) | VLEN;
      12'h008: return {16'd0, m_rd_wdog};
      12'h00C: return {16'd0, m_wr_wdog};
      12'h010: return {30'd0, m_status};
      12'h014: return {30'd0, m_enable};
      12'h030: return {23'd0, m_overflow, 5'd0, 3'(log_q.size())};
      12'h034: return {28'd0, head.cause};
      12'h038: return head.pa[31:0];
      12'h03C: return {16'd0, head.pa[47:32]};
      default: return 32'd0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      log_q.delete();
      m_rd_wdog  <= 16'h1000;
      m_wr_wdog  <= 16'h1000;
      m_status   <= 2'd0;
      m_enable   <= 2'd0;
      m_overflow <= 1'b0;
    end else begin
      // Outputs against the model
      assert (rd_wdog_limit == m_rd_wdog && wr_wdog_limit == m_wr_wdog)
      else $error("regs: watchdog limit differs from the model");
      assert (irq == |(m_status & m_enable))
      else $error("regs: irq differs from the model");
      if (access) begin
        assert (s_apb_pslverr == exp_slverr)
        else $error("regs: pslverr at 0x%03x differs from the model", s_apb_paddr);
        if (!s_apb_pwrite) begin
          assert (s_apb_prdata == exp_rdata)
          else
            $error(
                "regs: read 0x%03x gave 0x%08x, model 0x%08x", s_apb_paddr, s_apb_prdata, exp_rdata
            );
        end
      end

      // The slave samples read data in the setup phase
      if (setup) begin
        exp_rdata  <= model_read(s_apb_paddr);
        exp_slverr <= !listed(s_apb_paddr);
      end

      // Model update: writes, then the log
      if (write) begin
        case (s_apb_paddr)
          12'h008: m_rd_wdog <= s_apb_pwdata[15:0];
          12'h00C: m_wr_wdog <= s_apb_pwdata[15:0];
          12'h014: m_enable <= s_apb_pwdata[1:0];
          default: ;
        endcase
      end
      begin
        logic [1:0] status;
        logic       overflow;
        bit         full;
        status = m_status;
        overflow = m_overflow;
        full = (log_q.size() == LOG_DEPTH);
        if (write && s_apb_paddr == 12'h010) status = status & ~s_apb_pwdata[1:0];
        if (write && s_apb_paddr == 12'h040) begin
          if (log_q.size() > 0) void'(log_q.pop_front());
          else overflow = 1'b0;
        end
        if (werr_valid) begin
          if (full) begin
            overflow  = 1'b1;
            status[1] = 1'b1;
          end else begin
            log_q.push_back('{cause: werr_cause, pa: 48'({werr_line, {LINE_OFF{1'b0}}})});
            status[0] = 1'b1;
          end
        end
        m_status   <= status;
        m_overflow <= overflow;
      end
    end
  end

endmodule

bind ojv_regs ojv_regs_chk #(
    .VLEN    (VLEN),
    .NUM_RIDS(NUM_RIDS),
    .NUM_WIDS(NUM_WIDS),
    .PA_W    (PA_W)
) u_ojv_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .werr_valid   (wtrk_err_valid),
    .werr_cause   (wtrk_err_cause),
    .werr_line    (wtrk_err_line),
    .rd_wdog_limit(rd_wdog_limit),
    .wr_wdog_limit(wr_wdog_limit),
    .irq          (irq),
    .log_count    (log_count),
    .log_ready    (log_ready),
    .log_pop      (log_pop)
);
