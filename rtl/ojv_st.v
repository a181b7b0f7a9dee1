// Store unit: operand capture, data slots, line assembly and AXI writes
//
// We capture a store's data group into data slots and its mask and index
// registers into operand images before it completes, then assemble its lines
// from the slots after commit and write them over AXI. The capture, assembly and write-tracker
// parts are sub-modules; the two RAMs sit here between them, with their SECDED
// encoders in front and the image decoder behind.
`include "ojv_defs.vh"

module ojv_st #(
    parameter VLEN      = 512,
    parameter NUM_OPS   = 8,
    parameter NUM_SLOTS = 32,
    parameter NUM_IMGS  = 16,
    parameter NUM_WIDS  = 32,
    parameter PA_W      = 48,
    parameter AXI_ID_W  = 6
) (
    input wire clk,
    input wire rst_n,

    input wire               kill_valid,
    input wire [NUM_OPS-1:0] kill_ent,

    output wire [$clog2(NUM_SLOTS):0] st_free_slots,
    output wire [ $clog2(NUM_IMGS):0] st_free_imgs,

    input wire                       st_alloc_valid,
    input wire [$clog2(NUM_OPS)-1:0] st_alloc_ent,
    input wire [      `OJV_OP_W-1:0] st_alloc_rec,
    input wire [    `OJV_ELEM_W-1:0] st_alloc_split,

    output wire                       cap_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] cap_done_ent,
    output wire                       cap_lo_valid,
    output wire [    `OJV_ELEM_W-1:0] cap_lo,
    output wire                       cap_hi_valid,
    output wire [    `OJV_ELEM_W-1:0] cap_hi,

    output wire                   m_vrfb_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfb_reg,
    input  wire [       VLEN-1:0] s_vrfb_data,

    output wire                   pa_st_req_valid,
    input  wire                   pa_st_req_ready,
    output wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    input  wire                   pa_st_rsp_valid,
    input  wire [       VLEN-1:0] s_vrfa_data,

    input  wire                       img_rd_valid,
    input  wire [$clog2(NUM_OPS)-1:0] img_rd_ent,
    input  wire [                3:0] img_rd_idx,
    output wire [           VLEN-1:0] img_rd_data,
    output wire [        VLEN/64-1:0] img_rd_bad,

    input  wire                           sl_valid,
    output wire                           sl_ready,
    input  wire                           sl_end,
    input  wire [    $clog2(NUM_OPS)-1:0] sl_ent,
    input  wire [PA_W-$clog2(VLEN/8)-1:0] sl_line,
    input  wire [             VLEN/8-1:0] sl_bmask,
    input  wire [                    3:0] sl_rel,
    input  wire [     $clog2(VLEN/8)-1:0] sl_rot,
    input  wire                           sl_list,
    input  wire                           sl_ord,
    input  wire [         `OJV_PCS_W-1:0] sl_pieces,

    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [AXI_ID_W-1:0] m_axi_awid,
    output wire [    PA_W-1:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    output wire [    VLEN-1:0] m_axi_wdata,
    output wire [  VLEN/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    input  wire [AXI_ID_W-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,

    output wire                       st_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] st_done_ent,

    output wire                           wtrk_err_valid,
    output wire [         `OJV_LOG_W-1:0] wtrk_err_cause,
    output wire [PA_W-$clog2(VLEN/8)-1:0] wtrk_err_line,
    output wire                           wtrk_err_id_valid,
    output wire [           AXI_ID_W-1:0] wtrk_err_id,
    output wire                           asm_err_valid,
    output wire [         `OJV_LOG_W-1:0] asm_err_cause,
    output wire [PA_W-$clog2(VLEN/8)-1:0] asm_err_line,
    output wire                           asm_err_id_valid,
    output wire [           AXI_ID_W-1:0] asm_err_id,
    output wire [                    3:0] ce_sd_count,
    output wire [                    3:0] ce_oi_count,

    input wire [15:0] wr_wdog_limit,

    output wire idle
);

  localparam VLENB = VLEN / 8;
  localparam ENT_W = $clog2(NUM_OPS);
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam IMG_W = $clog2(NUM_IMGS);
  localparam LINE_W = PA_W - $clog2(VLENB);
  localparam GRANS = VLEN / `OJV_GRAN_W;
  localparam RAM_W = VLEN + GRANS * `OJV_CHK_W;

  wire                   slot_wr_en;
  wire    [  SLOT_W-1:0] slot_wr_addr;
  wire                   slot_rd_en;
  wire    [  SLOT_W-1:0] slot_rd_addr;
  wire    [   RAM_W-1:0] slot_rd_data;
  wire                   img_wr_en;
  wire    [   IMG_W-1:0] img_wr_addr;
  wire                   img_ram_rd_en;
  wire    [   IMG_W-1:0] img_ram_rd_addr;
  wire    [   RAM_W-1:0] img_ram_rd_data;

  // Check bits written beside the data
  wire    [   RAM_W-1:0] slot_wr_data;
  wire    [   RAM_W-1:0] img_wr_data;

  // Image read decode, registered so the AGU still sees data two cycles on
  wire    [    VLEN-1:0] img_fixed;
  wire    [   GRANS-1:0] img_corrected;
  wire    [   GRANS-1:0] img_uncorrectable;
  reg                    img_dec_valid_reg;
  reg     [    VLEN-1:0] img_data_reg;
  reg     [   GRANS-1:0] img_bad_reg;
  reg     [         3:0] ce_oi_reg;
  reg     [         3:0] ce_oi_next;
  integer                g;

  wire    [   ENT_W-1:0] lk_ent;
  wire    [8*SLOT_W-1:0] lk_row;
  wire                   end_free_valid;
  wire    [   ENT_W-1:0] end_free_ent;
  wire                   rd_free_valid;
  wire    [   ENT_W-1:0] rd_free_ent;

  wire                   q_valid;
  wire                   q_ready;
  wire                   q_is_line;
  wire                   q_end;
  wire                   q_ord;
  wire    [   ENT_W-1:0] q_ent;
  wire    [  LINE_W-1:0] q_line;
  wire    [   VLENB-1:0] q_strb;
  wire    [    VLEN-1:0] q_data;

  wire                   cap_idle;
  wire                   asm_idle;
  wire                   wtrk_idle;

  ojv_st_cap #(
      .VLEN     (VLEN),
      .NUM_OPS  (NUM_OPS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_IMGS (NUM_IMGS)
  ) u_cap (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_ent       (kill_ent),
      .st_free_slots  (st_free_slots),
      .st_free_imgs   (st_free_imgs),
      .st_alloc_valid (st_alloc_valid),
      .st_alloc_ent   (st_alloc_ent),
      .st_alloc_rec   (st_alloc_rec),
      .st_alloc_split (st_alloc_split),
      .cap_done_valid (cap_done_valid),
      .cap_done_ent   (cap_done_ent),
      .cap_lo_valid   (cap_lo_valid),
      .cap_lo         (cap_lo),
      .cap_hi_valid   (cap_hi_valid),
      .cap_hi         (cap_hi),
      .m_vrfb_valid   (m_vrfb_valid),
      .m_vrfb_reg     (m_vrfb_reg),
      .pa_st_req_valid(pa_st_req_valid),
      .pa_st_req_ready(pa_st_req_ready),
      .pa_st_req_reg  (pa_st_req_reg),
      .pa_st_rsp_valid(pa_st_rsp_valid),
      .s_vrfa_data    (s_vrfa_data),
      .slot_wr_en     (slot_wr_en),
      .slot_wr_addr   (slot_wr_addr),
      .img_wr_en      (img_wr_en),
      .img_wr_addr    (img_wr_addr),
      .img_rd_valid   (img_rd_valid),
      .img_rd_ent     (img_rd_ent),
      .img_rd_idx     (img_rd_idx),
      .img_ram_rd_en  (img_ram_rd_en),
      .img_ram_rd_addr(img_ram_rd_addr),
      .lk_ent         (lk_ent),
      .lk_row         (lk_row),
      .end_free_valid (end_free_valid),
      .end_free_ent   (end_free_ent),
      .rd_free_valid  (rd_free_valid),
      .rd_free_ent    (rd_free_ent),
      .rd_free_slot   (slot_rd_addr),
      .cap_idle       (cap_idle)
  );

  // Encoders at capture
  genvar gran;
  generate
    for (gran = 0; gran < GRANS; gran = gran + 1) begin : g_enc
      ojv_secded_enc u_slot_enc (
          .data (s_vrfb_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .check(slot_wr_data[VLEN+gran*`OJV_CHK_W+:`OJV_CHK_W])
      );
      ojv_secded_enc u_img_enc (
          .data (s_vrfa_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .check(img_wr_data[VLEN+gran*`OJV_CHK_W+:`OJV_CHK_W])
      );
    end
  endgenerate

  assign slot_wr_data[VLEN-1:0] = s_vrfb_data;
  assign img_wr_data[VLEN-1:0]  = s_vrfa_data;

  // Data slots
  ojv_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(NUM_SLOTS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (slot_wr_en),
      .wr_addr(slot_wr_addr),
      .wr_data(slot_wr_data),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_data)
  );

  // Operand images
  ojv_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(NUM_IMGS)
  ) u_img_ram (
      .clk    (clk),
      .wr_en  (img_wr_en),
      .wr_addr(img_wr_addr),
      .wr_data(img_wr_data),
      .rd_en  (img_ram_rd_en),
      .rd_addr(img_ram_rd_addr),
      .rd_data(img_ram_rd_data)
  );

  // Image decode
  generate
    for (gran = 0; gran < GRANS; gran = gran + 1) begin : g_img_dec
      ojv_secded_dec u_dec (
          .data         (img_ram_rd_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .check        (img_ram_rd_data[VLEN+gran*`OJV_CHK_W+:`OJV_CHK_W]),
          .data_out     (img_fixed[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .corrected    (img_corrected[gran]),
          .uncorrectable(img_uncorrectable[gran])
      );
    end
  endgenerate

  always @* begin
    ce_oi_next = 4'd0;
    for (g = 0; g < GRANS; g = g + 1) begin
      ce_oi_next = ce_oi_next + {3'd0, img_dec_valid_reg & img_corrected[g]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      img_dec_valid_reg <= 1'b0;
      ce_oi_reg         <= 4'd0;
    end else begin
      img_dec_valid_reg <= img_ram_rd_en;
      ce_oi_reg         <= ce_oi_next;
    end
  end

  // Payload registers, not reset
  always @(posedge clk) begin
    if (img_dec_valid_reg) begin
      img_data_reg <= img_fixed;
      img_bad_reg  <= img_uncorrectable;
    end
  end

  assign img_rd_data = img_data_reg;
  assign img_rd_bad  = img_bad_reg;
  assign ce_oi_count = ce_oi_reg;

  ojv_st_asm #(
      .VLEN     (VLEN),
      .NUM_OPS  (NUM_OPS),
      .NUM_SLOTS(NUM_SLOTS),
      .PA_W     (PA_W)
  ) u_asm (
      .clk           (clk),
      .rst_n         (rst_n),
      .sl_valid      (sl_valid),
      .sl_ready      (sl_ready),
      .sl_end        (sl_end),
      .sl_ent        (sl_ent),
      .sl_line       (sl_line),
      .sl_bmask      (sl_bmask),
      .sl_rel        (sl_rel),
      .sl_rot        (sl_rot),
      .sl_list       (sl_list),
      .sl_ord        (sl_ord),
      .sl_pieces     (sl_pieces),
      .lk_ent        (lk_ent),
      .lk_row        (lk_row),
      .slot_rd_en    (slot_rd_en),
      .slot_rd_addr  (slot_rd_addr),
      .slot_rd_data  (slot_rd_data),
      .end_free_valid(end_free_valid),
      .end_free_ent  (end_free_ent),
      .rd_free_valid (rd_free_valid),
      .rd_free_ent   (rd_free_ent),
      .ce_sd_count   (ce_sd_count),
      .err_valid     (asm_err_valid),
      .err_line      (asm_err_line),
      .q_valid       (q_valid),
      .q_ready       (q_ready),
      .q_is_line     (q_is_line),
      .q_end         (q_end),
      .q_ord         (q_ord),
      .q_ent         (q_ent),
      .q_line        (q_line),
      .q_strb        (q_strb),
      .q_data        (q_data),
      .idle          (asm_idle)
  );

  ojv_st_wtrk #(
      .VLEN    (VLEN),
      .NUM_OPS (NUM_OPS),
      .NUM_WIDS(NUM_WIDS),
      .PA_W    (PA_W),
      .AXI_ID_W(AXI_ID_W)
  ) u_wtrk (
      .clk          (clk),
      .rst_n        (rst_n),
      .q_valid      (q_valid),
      .q_ready      (q_ready),
      .q_is_line    (q_is_line),
      .q_end        (q_end),
      .q_ord        (q_ord),
      .q_ent        (q_ent),
      .q_line       (q_line),
      .q_strb       (q_strb),
      .q_data       (q_data),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .st_done_valid(st_done_valid),
      .st_done_ent  (st_done_ent),
      .err_valid    (wtrk_err_valid),
      .err_cause    (wtrk_err_cause),
      .err_line     (wtrk_err_line),
      .err_id       (wtrk_err_id),
      .wr_wdog_limit(wr_wdog_limit),
      .idle         (wtrk_idle)
  );

  // Slot errors name a line but no transfer; tracker errors always name their entry
  assign asm_err_cause = `OJV_LOG_SLOT_DBE;
  assign asm_err_id_valid = 1'b0;
  assign asm_err_id = {AXI_ID_W{1'b0}};
  assign wtrk_err_id_valid = 1'b1;

  assign idle = cap_idle & asm_idle & wtrk_idle;

endmodule
