// Formal harness: read tracker and writeback together, VLEN 128, four read IDs
//
// Every input is free apart from the environment assumptions below. The
// harness tags each line through its address (bits 1:0 tag, bit 2 pass
// generation, bit 3 watched line, bit 4 ordered) and marks the data of one
// watched line and the register of one watched fill, so the assertions can
// follow them to the VRF port without looking inside the design. Fills carry
// all ones and no restore runs. Define CHECK_LIFE, CHECK_KILL, CHECK_CPL,
// CHECK_BYTES, CHECK_PROGRESS or CHECK_DBE to select the assertions of one
// proof. The read watchdog limit is free, and the reassembly buffer read may
// carry up to two flipped bits per granule (check bits only in the bytes
// proof, none in the kill proof).
`include "ojv_defs.vh"

module ojv_rtrk_wb_formal #(
    parameter VLEN       = 128,
    parameter NUM_RIDS   = 4,
    parameter PA_W       = 48,
    parameter AXI_ID_W   = 6,
    parameter BEAT_LIMIT = 8,
    parameter CPL_LIMIT  = 16
) (
    input wire clk,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                      ld_valid,
    input wire [    `OJV_TAG_W-1:0] ld_tag,
    input wire                      ld_gen,
    input wire                      ld_watch,
    input wire [        VLEN/8-1:0] ld_bmask,
    input wire [               1:0] ld_elem_low,
    input wire [               3:0] ld_reg_low,
    input wire [$clog2(VLEN/8)-1:0] ld_rot,
    input wire [               1:0] ld_eew,
    input wire                      ld_list,
    input wire                      ld_ord,
    input wire [    `OJV_PCS_W-1:0] ld_pieces,

    input wire                m_axi_arready,
    input wire                m_axi_rvalid,
    input wire [AXI_ID_W-1:0] m_axi_rid,
    input wire [         1:0] m_axi_rresp,
    input wire                m_axi_rlast,

    input wire                  fl_valid,
    input wire [`OJV_TAG_W-1:0] fl_tag,
    input wire                  fl_watch,
    input wire [           5:0] fl_reg_low,
    input wire [    VLEN/8-1:0] fl_bmask,

    input wire                    wbe_end_valid,
    input wire [  `OJV_TAG_W-1:0] wbe_end_tag,
    input wire                    wbe_end_fof,
    input wire                    wbe_end_err,
    input wire [             1:0] wbe_end_elem_low,
    input wire [`OJV_CAUSE_W-1:0] wbe_end_cause,

    input wire        cpl_ready,
    input wire [15:0] rd_wdog_limit,

    // Up to two flipped bits per 72-bit granule of a reassembly buffer read
    input wire [VLEN/64-1:0] ecc_flip_a,
    input wire [VLEN/64-1:0] ecc_flip_b,
    input wire [VLEN/64*7-1:0] ecc_pos_a,
    input wire [VLEN/64*7-1:0] ecc_pos_b
);

  localparam VLENB = VLEN / 8;
  localparam OFF_W = $clog2(VLENB);
  localparam LINE_W = PA_W - OFF_W;
  localparam RID_W = $clog2(NUM_RIDS);
  localparam TAG_W = `OJV_TAG_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam T_W = `OJV_TAG_W;
  localparam NUM_TAGS = `OJV_NUM_TAGS;
  localparam CNT_W = 4;
  localparam WAIT_W = 6;
  localparam TIMER_W = 5;
  localparam [7:0] MARK = 8'h5A;
  localparam GEN_BIT = T_W;
  localparam WATCH_BIT = T_W + 1;
  localparam ORD_BIT = T_W + 2;
  localparam FILL_WATCH_BIT = PREG_W - 1;
  localparam USED_W = 16;
  localparam GRANS = VLEN / `OJV_GRAN_W;
  localparam CODE_W = `OJV_GRAN_W + `OJV_CHK_W;
  localparam POS_W = OFF_W + 1;
  localparam [3:0] DBE_REG = 4'd15;

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire                    rst_n = started_reg;

  // Design under test
  wire                    ld_ready;
  wire                    m_axi_arvalid;
  wire [    AXI_ID_W-1:0] m_axi_arid;
  wire [        PA_W-1:0] m_axi_araddr;
  wire [             7:0] m_axi_arlen;
  wire [             2:0] m_axi_arsize;
  wire [             1:0] m_axi_arburst;
  wire                    m_axi_rready;
  wire                    rb_valid;
  wire                    rb_ready;
  wire [       RID_W-1:0] rb_id;
  wire [             1:0] rb_resp;
  wire                    rb_rd_en;
  wire [       RID_W-1:0] rb_rd_id;
  wire [        VLEN-1:0] rb_rd_data;
  wire [        VLEN-1:0] rb_rd_data_ram;
  wire [       VLENB-1:0] rb_rd_check_ram;
  wire [       TAG_W-1:0] rb_rd_tag;
  wire [       VLENB-1:0] rb_rd_bmask;
  wire [ `OJV_ELEM_W-1:0] rb_rd_elem;
  wire [      PREG_W-1:0] rb_rd_reg;
  wire [       OFF_W-1:0] rb_rd_rot;
  wire [    NUM_RIDS-1:0] rid_discard;
  wire                    rid_free_valid;
  wire [       RID_W-1:0] rid_free_id;
  wire                    rtrk_idle;
  wire                    fl_ready;
  wire                    wbe_issue_valid;
  wire [       TAG_W-1:0] wbe_issue_tag;
  wire                    m_vrfw_valid;
  wire [      PREG_W-1:0] m_vrfw_reg;
  wire [        VLEN-1:0] m_vrfw_data;
  wire [       VLENB-1:0] m_vrfw_be;
  wire                    cpl_valid;
  wire [       TAG_W-1:0] cpl_tag;
  wire                    cpl_trap;
  wire [`OJV_CAUSE_W-1:0] cpl_cause;
  wire [ `OJV_ELEM_W-1:0] cpl_vstart;
  wire                    cpl_vl_valid;
  wire [ `OJV_ELEM_W-1:0] cpl_vl;
  wire                    wb_idle;
  wire                    rb_rd_list;
  wire [  `OJV_PCS_W-1:0] rb_rd_pieces;
  wire                    rb_timeout;
  wire                    rb_free;
  wire [       VLENB-1:0] rb_rd_check;
  wire [             1:0] rb_rd_eew;
  wire [      LINE_W-1:0] rb_rd_line;
  wire [    NUM_RIDS-1:0] rid_killed;
  wire                    wb_err_valid;
  wire [  `OJV_LOG_W-1:0] wb_err_cause;
  wire [      LINE_W-1:0] wb_err_line;
  wire                    wb_err_id_valid;
  wire [             5:0] wb_err_id;
  wire [             3:0] ce_rb_count;
  wire                    rs_req_valid;
  wire [       TAG_W-1:0] rs_req_tag;
  wire [ `OJV_ELEM_W-1:0] rs_req_elem;
  wire [      PREG_W-1:0] rs_req_vd;
  wire [      PREG_W-1:0] rs_req_vdold;
  wire [             1:0] rs_req_eew;
  wire [             1:0] rs_req_demul;
  wire [             3:0] rs_req_nregs;

  // Element numbers only order errors, so two bits of them are enough
  wire [ `OJV_ELEM_W-1:0] ld_elem = {{(`OJV_ELEM_W - 2) {1'b0}}, ld_elem_low};
  wire [ `OJV_ELEM_W-1:0] wbe_end_elem = {{(`OJV_ELEM_W - 2) {1'b0}}, wbe_end_elem_low};

  // Line address: tag, pass generation, watched flag, ordered flag
  wire [      LINE_W-1:0] ld_line = {{(LINE_W - T_W - 3) {1'b0}}, ld_ord, ld_watch, ld_gen, ld_tag};
  wire [      PREG_W-1:0] ld_reg = {3'b000, ld_reg_low};
  wire [      PREG_W-1:0] fl_reg = {fl_watch, fl_reg_low};

  wire [        VLEN-1:0] m_axi_rdata;

  // xlat raises the issue event with every accepted load line
  assign wbe_issue_valid = ld_valid && ld_ready;
  assign wbe_issue_tag   = ld_tag;

  ojv_rtrk #(
      .VLEN    (VLEN),
      .NUM_RIDS(NUM_RIDS),
      .PA_W    (PA_W),
      .AXI_ID_W(AXI_ID_W)
  ) u_rtrk (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill_valid    (kill_valid),
      .kill_mask     (kill_mask),
      .ld_valid      (ld_valid),
      .ld_ready      (ld_ready),
      .ld_tag        (ld_tag),
      .ld_line       (ld_line),
      .ld_bmask      (ld_bmask),
      .ld_elem       (ld_elem),
      .ld_reg        (ld_reg),
      .ld_rot        (ld_rot),
      .ld_eew        (ld_eew),
      .ld_list       (ld_list),
      .ld_ord        (ld_ord),
      .ld_pieces     (ld_pieces),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .rb_valid      (rb_valid),
      .rb_ready      (rb_ready),
      .rb_id         (rb_id),
      .rb_resp       (rb_resp),
      .rb_timeout    (rb_timeout),
      .rb_free       (rb_free),
      .rb_rd_en      (rb_rd_en),
      .rb_rd_id      (rb_rd_id),
      .rb_rd_data    (rb_rd_data_ram),
      .rb_rd_check   (rb_rd_check_ram),
      .rb_rd_tag     (rb_rd_tag),
      .rb_rd_bmask   (rb_rd_bmask),
      .rb_rd_elem    (rb_rd_elem),
      .rb_rd_reg     (rb_rd_reg),
      .rb_rd_rot     (rb_rd_rot),
      .rb_rd_eew     (rb_rd_eew),
      .rb_rd_line    (rb_rd_line),
      .rb_rd_list    (rb_rd_list),
      .rb_rd_pieces  (rb_rd_pieces),
      .rid_discard   (rid_discard),
      .rid_killed    (rid_killed),
      .rid_free_valid(rid_free_valid),
      .rid_free_id   (rid_free_id),
      .rd_wdog_limit (rd_wdog_limit),
      .idle          (rtrk_idle)
  );

  // Buffer errors: each read of a slot picks its own flips, which stay on the
  // read data until the next read, as a RAM error would
  reg  [ GRANS*CODE_W-1:0] ecc_flip;
  reg  [        GRANS-1:0] ecc_bad;
  reg  [         VLEN-1:0] flip_data_reg;
  reg  [        VLENB-1:0] flip_check_reg;
  integer g;
  always @* begin
    for (g = 0; g < GRANS; g = g + 1) begin
      ecc_flip[g*CODE_W+:CODE_W] =
          ({{(CODE_W - 1) {1'b0}}, ecc_flip_a[g]} << ecc_pos_a[g*7+:7]) |
          ({{(CODE_W - 1) {1'b0}}, ecc_flip_b[g]} << ecc_pos_b[g*7+:7]);
      ecc_bad[g] = ecc_flip_a[g] && ecc_flip_b[g] && (ecc_pos_a[g*7+:7] != ecc_pos_b[g*7+:7]);
    end
  end
  always @(posedge clk) begin
    if (rb_rd_en) begin
      for (g = 0; g < GRANS; g = g + 1) begin
        flip_data_reg[g*`OJV_GRAN_W+:`OJV_GRAN_W] <= ecc_flip[g*CODE_W+:`OJV_GRAN_W];
        flip_check_reg[g*`OJV_CHK_W+:`OJV_CHK_W]  <= ecc_flip[g*CODE_W+`OJV_GRAN_W+:`OJV_CHK_W];
      end
    end
  end
  assign rb_rd_data  = rb_rd_data_ram ^ flip_data_reg;
  assign rb_rd_check = rb_rd_check_ram ^ flip_check_reg;

  ojv_wb #(
      .VLEN    (VLEN),
      .NUM_RIDS(NUM_RIDS),
      .PA_W    (PA_W)
  ) u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_mask      (kill_mask),
      .rb_valid       (rb_valid),
      .rb_ready       (rb_ready),
      .rb_id          (rb_id),
      .rb_resp        (rb_resp),
      .rb_timeout     (rb_timeout),
      .rb_free        (rb_free),
      .rb_rd_en       (rb_rd_en),
      .rb_rd_id       (rb_rd_id),
      .rb_rd_data     (rb_rd_data),
      .rb_rd_check    (rb_rd_check),
      .rb_rd_tag      (rb_rd_tag),
      .rb_rd_bmask    (rb_rd_bmask),
      .rb_rd_elem     (rb_rd_elem),
      .rb_rd_reg      (rb_rd_reg),
      .rb_rd_rot      (rb_rd_rot),
      .rb_rd_eew      (rb_rd_eew),
      .rb_rd_line     (rb_rd_line),
      .rb_rd_list     (rb_rd_list),
      .rb_rd_pieces   (rb_rd_pieces),
      .rid_discard    (rid_discard),
      .rid_killed     (rid_killed),
      .rid_free_valid (rid_free_valid),
      .rid_free_id    (rid_free_id),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_tag         (fl_tag),
      .fl_reg         (fl_reg),
      .fl_bmask       (fl_bmask),
      .fl_restore     (1'b0),
      .fl_data        ({VLEN{1'b1}}),
      .ri_valid       (1'b0),
      .ri_tag         ({TAG_W{1'b0}}),
      .ri_vd          ({PREG_W{1'b0}}),
      .ri_vdold       ({PREG_W{1'b0}}),
      .ri_eew         (2'd0),
      .ri_demul       (2'd0),
      .ri_nregs       (4'd0),
      .rs_req_valid   (rs_req_valid),
      .rs_req_ready   (1'b0),
      .rs_req_tag     (rs_req_tag),
      .rs_req_elem    (rs_req_elem),
      .rs_req_vd      (rs_req_vd),
      .rs_req_vdold   (rs_req_vdold),
      .rs_req_eew     (rs_req_eew),
      .rs_req_demul   (rs_req_demul),
      .rs_req_nregs   (rs_req_nregs),
      .wbe_issue_valid(wbe_issue_valid),
      .wbe_issue_tag  (wbe_issue_tag),
      .wbe_end_valid  (wbe_end_valid),
      .wbe_end_tag    (wbe_end_tag),
      .wbe_end_fof    (wbe_end_fof),
      .wbe_end_err    (wbe_end_err),
      .wbe_end_elem   (wbe_end_elem),
      .wbe_end_cause  (wbe_end_cause),
      .m_vrfw_valid   (m_vrfw_valid),
      .m_vrfw_reg     (m_vrfw_reg),
      .m_vrfw_data    (m_vrfw_data),
      .m_vrfw_be      (m_vrfw_be),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_tag        (cpl_tag),
      .cpl_trap       (cpl_trap),
      .cpl_cause      (cpl_cause),
      .cpl_vstart     (cpl_vstart),
      .cpl_vl_valid   (cpl_vl_valid),
      .cpl_vl         (cpl_vl),
      .wb_err_valid   (wb_err_valid),
      .wb_err_cause   (wb_err_cause),
      .wb_err_line    (wb_err_line),
      .wb_err_id_valid(wb_err_id_valid),
      .wb_err_id      (wb_err_id),
      .ce_rb_count    (ce_rb_count),
      .idle           (wb_idle)
  );

  // Events
  wire                  ld_fire = ld_valid && ld_ready;
  wire                  ar_fire = m_axi_arvalid && m_axi_arready;
  wire                  beat = m_axi_rvalid && m_axi_rready;
  wire                  taken = cpl_valid && cpl_ready;
  wire    [    T_W-1:0] ld_t = ld_tag;
  wire    [    T_W-1:0] fl_t = fl_tag;
  wire    [    T_W-1:0] end_t = wbe_end_tag;
  wire    [  RID_W-1:0] ar_idx = m_axi_arid[RID_W-1:0];
  wire    [  RID_W-1:0] r_idx = m_axi_rid[RID_W-1:0];
  wire    [    T_W-1:0] cpl_t = cpl_tag[T_W-1:0];
  wire    [    T_W-1:0] ar_t = m_axi_araddr[OFF_W+:T_W];
  wire                  ar_gen = m_axi_araddr[OFF_W+GEN_BIT];
  wire                  ar_watch = m_axi_araddr[OFF_W+WATCH_BIT];
  wire                  ar_ord = m_axi_araddr[OFF_W+ORD_BIT];
  wire                  ld_killed = kill_valid && kill_mask[ld_tag];
  wire                  fl_killed = kill_valid && kill_mask[fl_tag];

  // Destination bytes of the arriving line: hi part in ld_reg, lo part in
  // ld_reg - 1, as wb places them
  wire    [2*VLENB-1:0] ld_rot_2x = {ld_bmask, ld_bmask} >> ld_rot;
  wire    [  VLENB-1:0] ld_lo_sel = ~({VLENB{1'b1}} >> ld_rot);
  wire    [  VLENB-1:0] ld_hi_be = ld_rot_2x[VLENB-1:0] & ~ld_lo_sel;
  wire    [  VLENB-1:0] ld_lo_be = ld_rot_2x[VLENB-1:0] & ld_lo_sel;

  // Marked bytes of the VRF write
  reg     [  VLENB-1:0] vrfw_mark;
  integer               b;
  always @* begin
    for (b = 0; b < VLENB; b = b + 1) begin
      vrfw_mark[b] = m_vrfw_be[b] && (m_vrfw_data[8*b+:8] == MARK);
    end
  end

  // Per-pass shadow
  reg  [NUM_TAGS-1:0] end_reg;
  reg  [NUM_TAGS-1:0] gen_reg;
  reg  [   CNT_W-1:0] lines_reg                                                [0:NUM_TAGS-1];
  reg  [   CNT_W-1:0] due_reg                                                  [0:NUM_TAGS-1];
  reg  [  WAIT_W-1:0] wait_reg                                                 [0:NUM_TAGS-1];
  reg  [   OFF_W-1:0] rot_reg                                                  [0:NUM_TAGS-1];
  reg  [NUM_TAGS-1:0] rot_set_reg;
  reg  [  USED_W-1:0] used_reg                                                 [0:NUM_TAGS-1];

  // Per-ID shadow
  reg  [NUM_RIDS-1:0] id_alloc_reg;
  reg  [NUM_RIDS-1:0] id_out_reg;
  reg  [NUM_RIDS-1:0] id_got_reg;
  reg  [NUM_RIDS-1:0] id_dead_reg;
  reg  [NUM_RIDS-1:0] id_ord_reg;
  reg  [NUM_RIDS-1:0] id_tentry_reg;
  reg  [NUM_RIDS-1:0] id_tout_reg;
  reg  [     T_W-1:0] id_tag_reg                                               [0:NUM_RIDS-1];
  reg  [ TIMER_W-1:0] id_timer_reg                                             [0:NUM_RIDS-1];
  reg  [     RID_W:0] alloc_cnt_reg;

  // AR as seen last cycle
  reg                 ar_hold_reg;
  reg  [AXI_ID_W-1:0] ar_id_reg;
  reg  [    PA_W-1:0] ar_addr_reg;
  reg  [        12:0] ar_fmt_reg;

  // Watched line
  reg                 wl_picked_reg;
  reg                 wl_dead_reg;
  reg                 wl_done_reg;
  reg                 wl_ar_reg;
  reg                 wl_err_reg;
  reg                 wl_idlive_reg;
  reg  [   GRANS-1:0] wl_bad_reg;
  reg  [   VLENB-1:0] wl_bmask_reg;
  reg  [   OFF_W-1:0] wl_rot_reg;
  reg  [         1:0] wl_eew_reg;
  reg  [         1:0] wl_elem_reg;
  reg  [ 2*VLENB-1:0] wl_pos_wr_reg;
  reg  [NUM_TAGS-1:0] fof_reg;
  reg  [NUM_TAGS-1:0] other_err_reg;
  reg  [     T_W-1:0] wl_tag_reg;
  reg  [   RID_W-1:0] wl_id_reg;
  reg  [  PREG_W-1:0] wl_reg_reg;
  reg  [   VLENB-1:0] wl_hi_reg;
  reg  [   VLENB-1:0] wl_lo_reg;
  reg  [   VLENB-1:0] wl_wr_hi_reg;
  reg  [   VLENB-1:0] wl_wr_lo_reg;

  // Watched fill
  reg                 wf_picked_reg;
  reg                 wf_dead_reg;
  reg                 wf_done_reg;
  reg                 wf_written_reg;
  reg  [     T_W-1:0] wf_tag_reg;
  reg  [   VLENB-1:0] wf_be_reg;

  wire                ar_new = m_axi_arvalid && !ar_hold_reg;
  wire                wl_pick = ld_fire && ld_line[WATCH_BIT];
  wire                wf_pick = fl_valid && fl_ready && fl_reg[FILL_WATCH_BIT];
  wire                wl_kill_now = kill_valid && kill_mask[wl_tag_reg];
  wire                wf_kill_now = kill_valid && kill_mask[wf_tag_reg];
  wire                wl_live = wl_picked_reg && !wl_dead_reg && !wl_done_reg;
  wire                wf_live = wf_picked_reg && !wf_dead_reg && !wf_done_reg;
  wire                wl_beat = beat && wl_ar_reg && (r_idx == wl_id_reg);
  wire                tout_pop = rb_valid && rb_ready && rb_timeout;
  wire                wl_slot_rd = rb_rd_en && wl_idlive_reg && (rb_rd_id == wl_id_reg);

  // Beat data is the mark on the watched line and zero elsewhere; wb never
  // looks at data values
  assign m_axi_rdata = wl_beat ? {VLENB{MARK}} : {VLEN{1'b0}};

  integer t;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_reg        <= {NUM_TAGS{1'b0}};
      gen_reg        <= {NUM_TAGS{1'b0}};
      rot_set_reg    <= {NUM_TAGS{1'b0}};
      id_alloc_reg   <= {NUM_RIDS{1'b0}};
      id_out_reg     <= {NUM_RIDS{1'b0}};
      id_got_reg     <= {NUM_RIDS{1'b0}};
      id_dead_reg    <= {NUM_RIDS{1'b0}};
      id_ord_reg     <= {NUM_RIDS{1'b0}};
      id_tentry_reg  <= {NUM_RIDS{1'b0}};
      id_tout_reg    <= {NUM_RIDS{1'b0}};
      wl_idlive_reg  <= 1'b0;
      wl_bad_reg     <= {GRANS{1'b0}};
      wl_pos_wr_reg  <= {(2 * VLENB) {1'b0}};
      fof_reg        <= {NUM_TAGS{1'b0}};
      other_err_reg  <= {NUM_TAGS{1'b0}};
      alloc_cnt_reg  <= {(RID_W + 1) {1'b0}};
      ar_hold_reg    <= 1'b0;
      wl_picked_reg  <= 1'b0;
      wl_dead_reg    <= 1'b0;
      wl_done_reg    <= 1'b0;
      wl_ar_reg      <= 1'b0;
      wl_err_reg     <= 1'b0;
      wl_wr_hi_reg   <= {VLENB{1'b0}};
      wl_wr_lo_reg   <= {VLENB{1'b0}};
      wf_picked_reg  <= 1'b0;
      wf_dead_reg    <= 1'b0;
      wf_done_reg    <= 1'b0;
      wf_written_reg <= 1'b0;
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        lines_reg[t] <= {CNT_W{1'b0}};
        due_reg[t]   <= {CNT_W{1'b0}};
        wait_reg[t]  <= {WAIT_W{1'b0}};
        used_reg[t]  <= {USED_W{1'b0}};
      end
      for (i = 0; i < NUM_RIDS; i = i + 1) begin
        id_timer_reg[i] <= {TIMER_W{1'b0}};
      end
    end else begin
      // AR history
      ar_hold_reg <= m_axi_arvalid && !m_axi_arready;
      ar_id_reg <= m_axi_arid;
      ar_addr_reg <= m_axi_araddr;
      ar_fmt_reg <= {m_axi_arlen, m_axi_arsize, m_axi_arburst};

      // ID allocation count
      alloc_cnt_reg <= alloc_cnt_reg + {{RID_W{1'b0}}, ar_new} - {{RID_W{1'b0}}, rid_free_valid};

      // Per-ID state
      for (i = 0; i < NUM_RIDS; i = i + 1) begin
        if (id_out_reg[i]) id_timer_reg[i] <= id_timer_reg[i] + 1'b1;
        if (kill_valid && kill_mask[id_tag_reg[i]] && id_alloc_reg[i]) id_dead_reg[i] <= 1'b1;
        if (ar_new && ar_idx == i) begin
          id_alloc_reg[i] <= 1'b1;
          id_tag_reg[i]   <= ar_t;
          id_dead_reg[i]  <= (ar_gen != gen_reg[ar_t]) || (kill_valid && kill_mask[ar_t]);
          id_ord_reg[i]   <= ar_ord;
        end
        if (ar_fire && ar_idx == i) begin
          id_out_reg[i]   <= 1'b1;
          id_timer_reg[i] <= {TIMER_W{1'b0}};
        end
        if (beat && r_idx == i) begin
          id_out_reg[i] <= 1'b0;
          id_got_reg[i] <= 1'b1;
          id_ord_reg[i] <= 1'b0;
        end
        if (tout_pop && rb_id == i) begin
          id_tentry_reg[i] <= 1'b1;
          id_tout_reg[i]   <= 1'b1;
        end
        if (rid_free_valid && rid_free_id == i) begin
          id_alloc_reg[i]  <= 1'b0;
          id_got_reg[i]    <= 1'b0;
          id_dead_reg[i]   <= 1'b0;
          id_tentry_reg[i] <= 1'b0;
          id_tout_reg[i]   <= 1'b0;
        end
      end

      // Per-pass state
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        if (ld_fire && ld_t == t) begin
          lines_reg[t] <= lines_reg[t] + 1'b1;
          rot_reg[t] <= ld_rot;
          rot_set_reg[t] <= 1'b1;
          used_reg[t] <= used_reg[t] | ({{(USED_W - 1) {1'b0}}, 1'b1} << ld_reg[3:0]);
        end
        // A line counts off at its timeout entry or, without one, when its
        // ID is freed
        if ((rid_free_valid && !id_dead_reg[rid_free_id] && !id_tout_reg[rid_free_id] &&
             id_tag_reg[rid_free_id] == t) ||
            (tout_pop && !id_dead_reg[rb_id] && id_tag_reg[rb_id] == t)) begin
          lines_reg[t] <= lines_reg[t] - 1'b1 + {{(CNT_W - 1) {1'b0}}, (ld_fire && ld_t == t)};
        end
        // Beats still due. A timeout entry can be popped in the cycle in
        // which the late beat of its ID arrives, and then only the beat counts.
        due_reg[t] <= due_reg[t] + {{(CNT_W - 1) {1'b0}}, (ld_fire && ld_t == t)} -
            {{(CNT_W - 1) {1'b0}},
             (beat && !id_dead_reg[r_idx] && !id_tout_reg[r_idx] && id_tag_reg[r_idx] == t)} -
            {{(CNT_W - 1) {1'b0}},
             (tout_pop && !id_dead_reg[rb_id] && !id_got_reg[rb_id] && !(beat && r_idx == rb_id) &&
              id_tag_reg[rb_id] == t)};
        if (wbe_end_valid && end_t == t) fof_reg[t] <= wbe_end_fof;

        // Errors of the pass other than the watched line's
        if ((wbe_end_valid && wbe_end_err && end_t == t) ||
            (beat && m_axi_rresp[1] && id_tag_reg[r_idx] == t && !(wl_ar_reg && r_idx == wl_id_reg)) ||
            (tout_pop && id_tag_reg[rb_id] == t && !(wl_idlive_reg && rb_id == wl_id_reg)) ||
            (rb_rd_en && ecc_bad != {GRANS{1'b0}} && id_tag_reg[rb_rd_id] == t && !wl_slot_rd)) begin
          other_err_reg[t] <= 1'b1;
        end
        if (wbe_end_valid && end_t == t) end_reg[t] <= 1'b1;
        if (end_reg[t] && due_reg[t] == {CNT_W{1'b0}}) begin
          if (wait_reg[t] != {WAIT_W{1'b1}}) wait_reg[t] <= wait_reg[t] + 1'b1;
        end
        if ((taken && cpl_t == t) || (kill_valid && kill_mask[t])) begin
          end_reg[t]     <= 1'b0;
          gen_reg[t]     <= !gen_reg[t];
          lines_reg[t]   <= {CNT_W{1'b0}};
          due_reg[t]     <= {CNT_W{1'b0}};
          wait_reg[t]    <= {WAIT_W{1'b0}};
          rot_set_reg[t] <= 1'b0;
          used_reg[t]    <= {USED_W{1'b0}};
          other_err_reg[t] <= 1'b0;
        end
      end

      // Watched line
      if (m_vrfw_valid && wl_picked_reg) begin
        if (m_vrfw_reg == wl_reg_reg) wl_wr_hi_reg <= wl_wr_hi_reg | vrfw_mark;
        if (m_vrfw_reg == wl_reg_reg - 1'b1) wl_wr_lo_reg <= wl_wr_lo_reg | vrfw_mark;
      end
      if (wl_pick) begin
        wl_picked_reg <= 1'b1;
        wl_dead_reg   <= ld_killed;
        wl_tag_reg    <= ld_t;
        wl_reg_reg    <= ld_reg;
        wl_hi_reg     <= ld_hi_be;
        wl_lo_reg     <= ld_lo_be;
        wl_wr_hi_reg  <= {VLENB{1'b0}};
        wl_wr_lo_reg  <= {VLENB{1'b0}};
        wl_bmask_reg  <= ld_bmask;
        wl_rot_reg    <= ld_rot;
        wl_eew_reg    <= ld_eew;
        wl_elem_reg   <= ld_elem_low;
      end
      if (wl_live && wl_kill_now) wl_dead_reg <= 1'b1;
      if (wl_slot_rd) wl_bad_reg <= ecc_bad;
      if (rid_free_valid && wl_idlive_reg && rid_free_id == wl_id_reg) wl_idlive_reg <= 1'b0;
      if (tout_pop && wl_idlive_reg && rb_id == wl_id_reg) wl_err_reg <= 1'b1;
      if (m_vrfw_valid && m_vrfw_reg == {3'b000, DBE_REG}) begin
        wl_pos_wr_reg[VLENB+:VLENB] <= wl_pos_wr_reg[VLENB+:VLENB] | m_vrfw_be;
      end
      if (m_vrfw_valid && m_vrfw_reg == {3'b000, DBE_REG - 4'd1}) begin
        wl_pos_wr_reg[0+:VLENB] <= wl_pos_wr_reg[0+:VLENB] | m_vrfw_be;
      end
      if (wl_live && taken && cpl_t == wl_tag_reg) wl_done_reg <= 1'b1;
      if (ar_new && ar_watch) begin
        wl_ar_reg     <= 1'b1;
        wl_idlive_reg <= 1'b1;
        wl_id_reg     <= ar_idx;
      end
      if (wl_beat) begin
        wl_ar_reg <= 1'b0;
        if (m_axi_rresp[1]) wl_err_reg <= 1'b1;
      end

      // Watched fill
      if (wf_pick) begin
        wf_picked_reg <= 1'b1;
        wf_dead_reg   <= fl_killed;
        wf_tag_reg    <= fl_t;
        wf_be_reg     <= fl_bmask;
      end
      if (wf_live && wf_kill_now) wf_dead_reg <= 1'b1;
      if (wf_live && taken && cpl_t == wf_tag_reg) wf_done_reg <= 1'b1;
      if (m_vrfw_valid && m_vrfw_reg[FILL_WATCH_BIT]) wf_written_reg <= 1'b1;
    end
  end

  // Environment
  integer k;
  always @* begin
    if (rst_n) begin
      // A flipped bit lies inside its granule. The bytes proof follows the
      // watched data by its value, and overlapping list pieces OR their
      // bytes, so there the flips hit check bits only. The kill proof has
      // the same forgery, and with check-bit flips alone it spent over five
      // minutes on cycle 9, so it runs without flips.
      for (k = 0; k < GRANS; k = k + 1) begin
        if (ecc_flip_a[k]) assume (ecc_pos_a[k*7+:7] < CODE_W);
        if (ecc_flip_b[k]) assume (ecc_pos_b[k*7+:7] < CODE_W);
`ifdef CHECK_KILL
        assume (!ecc_flip_a[k] && !ecc_flip_b[k]);
`endif
`ifdef CHECK_BYTES
        if (ecc_flip_a[k]) assume (ecc_pos_a[k*7+:7] >= `OJV_GRAN_W);
        if (ecc_flip_b[k]) assume (ecc_pos_b[k*7+:7] >= `OJV_GRAN_W);
`endif
      end

      // Load lines: handshake, tags, pass order, one watched line
      if (ld_valid) begin
        assume (ld_line[GEN_BIT] == gen_reg[ld_t]);
        assume (!end_reg[ld_t]);
        assume (ld_bmask != {VLENB{1'b0}});
        assume (ld_reg_low != 4'd0);
`ifdef CHECK_BYTES
        // Contiguous lines only. Lines of one pass share their rotation and
        // never share a register.
        assume (!ld_list);
        assume (!used_reg[ld_t][ld_reg[3:0]]);
        assume (!rot_set_reg[ld_t] || ld_rot == rot_reg[ld_t]);
`endif
        if (ld_line[WATCH_BIT]) assume (!wl_picked_reg);
`ifdef CHECK_DBE
        // Contiguous lines. Registers 14 and 15 belong to the watched line
        // alone, so every write to them is one of its bytes.
        assume (!ld_list);
        if (ld_line[WATCH_BIT]) assume (ld_reg_low == DBE_REG);
        else assume (ld_reg_low < DBE_REG - 4'd1);
`endif
      end

      // Pass end, once per pass
      if (wbe_end_valid) begin
        assume (!end_reg[end_t]);
      end

      // Fills come before the pass end and have a byte, one watched fill
      if (fl_valid) begin
        assume (!end_reg[fl_t]);
        assume (fl_bmask != {VLENB{1'b0}});
        if (fl_reg[FILL_WATCH_BIT]) assume (!wf_picked_reg);
`ifdef CHECK_DBE
        assume (fl_reg != {3'b000, DBE_REG} && fl_reg != {3'b000, DBE_REG - 4'd1});
`endif
      end

      // R beats: one per accepted AR, single beat, watched data marked
      if (m_axi_rvalid) begin
        assume (m_axi_rid < NUM_RIDS);
        assume (id_out_reg[r_idx]);
        assume (m_axi_rlast);
      end

`ifdef CHECK_PROGRESS
      // Progress: no kill or fill, AR and completion always taken, beats
      // back within BEAT_LIMIT cycles
      assume (!kill_valid);
      assume (!fl_valid);
      assume (!ld_valid || (!ld_list && !ld_ord));
      assume (m_axi_arready);
      assume (cpl_ready);
      for (k = 0; k < NUM_RIDS; k = k + 1) begin
        if (id_out_reg[k] && id_timer_reg[k] >= BEAT_LIMIT - 1) begin
          assume (m_axi_rvalid && r_idx == k);
        end
      end
`endif
    end else begin
      assume (!ld_valid && !m_axi_rvalid && !fl_valid && !wbe_end_valid);
    end
  end

  // Load line handshake: held until taken unless its tag is killed
  reg ld_hold_reg = 1'b0;
  reg [TAG_W+LINE_W+VLENB+`OJV_ELEM_W+PREG_W+OFF_W+2+1+`OJV_PCS_W-1:0] ld_prev_reg;
  reg [TAG_W-1:0] ld_prev_tag_reg;
  always @(posedge clk) begin
    ld_hold_reg     <= rst_n && ld_valid && !ld_ready && !ld_killed;
    ld_prev_reg     <= {ld_tag, ld_line, ld_bmask, ld_elem, ld_reg, ld_rot, ld_eew, ld_list, ld_pieces};
    ld_prev_tag_reg <= ld_tag;
  end
  always @* begin
    if (rst_n && ld_hold_reg && !(kill_valid && kill_mask[ld_prev_tag_reg])) begin
      assume (ld_valid && {ld_tag, ld_line, ld_bmask, ld_elem, ld_reg, ld_rot, ld_eew, ld_list,
                           ld_pieces} == ld_prev_reg);
    end
  end

  // Watched line under buffer errors. Its byte k lands at position
  // VLENB + k - rot of registers 14 and 15 taken as one, and position p holds
  // element wl_elem + (p >> eew) - (p0 >> eew), p0 being the position of its
  // first active byte.
  wire [2*VLENB-1:0] wl_pos_act = {wl_bmask_reg, {VLENB{1'b0}}} >> wl_rot_reg;
  reg  [  VLENB-1:0] wl_bad_bytes;
  reg  [2*VLENB-1:0] wl_pos_bad;
  reg  [2*VLENB-1:0] wl_pos_ok;
  reg  [  POS_W-1:0] wl_first_pos;
  reg  [  POS_W-1:0] wl_bad_pos;
  reg                wl_dbe;
  integer p;
  always @* begin
    for (b = 0; b < VLENB; b = b + 1) begin
      wl_bad_bytes[b] = wl_bad_reg[b/(`OJV_GRAN_W/8)];
    end
    wl_pos_bad   = {wl_bmask_reg & wl_bad_bytes, {VLENB{1'b0}}} >> wl_rot_reg;
    wl_dbe       = |wl_pos_bad;
    wl_first_pos = {POS_W{1'b0}};
    wl_bad_pos   = {POS_W{1'b0}};
    for (p = 2 * VLENB - 1; p >= 0; p = p - 1) begin
      if (wl_pos_act[p]) wl_first_pos = p[POS_W-1:0];
      if (wl_pos_bad[p]) wl_bad_pos = p[POS_W-1:0];
    end
    for (p = 0; p < 2 * VLENB; p = p + 1) begin
      wl_pos_ok[p] = wl_pos_act[p] && !(wl_dbe && ((p[POS_W-1:0] >> wl_eew_reg) >= (wl_bad_pos >> wl_eew_reg)));
    end
  end
  wire [`OJV_ELEM_W-1:0] wl_trap_elem = {{(`OJV_ELEM_W - 2) {1'b0}}, wl_elem_reg} +
      {{(`OJV_ELEM_W - POS_W) {1'b0}}, (wl_bad_pos >> wl_eew_reg)} -
      {{(`OJV_ELEM_W - POS_W) {1'b0}}, (wl_first_pos >> wl_eew_reg)};

  // Properties
  always @* begin
    if (rst_n) begin
`ifdef CHECK_LIFE
      // AR: known ID, not allocated, stable while waiting, one beat of format
      if (ar_new) begin
        assert (m_axi_arid < NUM_RIDS);
        assert (!id_alloc_reg[ar_idx]);
        assert (ar_gen == gen_reg[ar_t]);
      end

      // An ordered AR only when every earlier ordered read has had its beat
      if (ar_new && ar_ord) begin
        assert (id_ord_reg == {NUM_RIDS{1'b0}});
      end
      if (ar_hold_reg) begin
        assert (m_axi_arvalid);
        assert (m_axi_arid == ar_id_reg && m_axi_araddr == ar_addr_reg);
        assert ({m_axi_arlen, m_axi_arsize, m_axi_arburst} == ar_fmt_reg);
      end
      if (m_axi_arvalid) begin
        assert (m_axi_arlen == 8'd0 && m_axi_arsize == OFF_W && m_axi_arburst == 2'b01);
      end
      assert (alloc_cnt_reg <= NUM_RIDS);
      assert (m_axi_rready);

      // Free: only an allocated ID whose beat is back
      if (rid_free_valid) begin
        assert (id_alloc_reg[rid_free_id]);
        assert (id_got_reg[rid_free_id]);
      end

      // Timeout entries: one per AR at most, for an allocated ID, never after
      // its ID has been freed
      if (rb_valid && rb_timeout) begin
        assert (id_alloc_reg[rb_id]);
        assert (!id_tentry_reg[rb_id]);
        assert (rid_discard[rb_id]);
      end
`endif

`ifdef CHECK_KILL
      // Nothing of a killed watched line or fill reaches the VRF
      if (m_vrfw_valid && vrfw_mark != {VLENB{1'b0}}) begin
        assert (wl_picked_reg && !wl_dead_reg && !wl_kill_now);
      end
      if (m_vrfw_valid && m_vrfw_reg[FILL_WATCH_BIT]) begin
        assert (wf_picked_reg && !wf_dead_reg && !wf_kill_now);
      end
`endif

`ifdef CHECK_CPL
      // Completion: pass ended, every line consumed, once per pass
      if (cpl_valid) begin
        assert (cpl_tag < NUM_TAGS);
        assert (end_reg[cpl_t]);
        assert (lines_reg[cpl_t] == {CNT_W{1'b0}});
      end

      // Consumed lines never outnumber issued ones
      if (rid_free_valid && !id_dead_reg[rid_free_id] && !id_tout_reg[rid_free_id]) begin
        assert (lines_reg[id_tag_reg[rid_free_id]] != {CNT_W{1'b0}});
      end
      if (tout_pop && !id_dead_reg[rb_id]) begin
        assert (lines_reg[id_tag_reg[rb_id]] != {CNT_W{1'b0}});
      end
`endif

`ifdef CHECK_BYTES
      // Watched line and fill written in full before their completion
      if (cpl_valid) begin
        if (wl_live && wl_tag_reg == cpl_t && !wl_err_reg && !wl_dbe) begin
          assert (!wl_ar_reg);
          assert (wl_wr_hi_reg == wl_hi_reg && wl_wr_lo_reg == wl_lo_reg);
        end
        if (wf_live && wf_tag_reg == cpl_t) begin
          assert (wf_written_reg);
        end
      end

      // Watched bytes: right place, once, never after completion or an error
      if (m_vrfw_valid && vrfw_mark != {VLENB{1'b0}}) begin
        assert (wl_picked_reg && !wl_done_reg && !wl_err_reg);
        if (m_vrfw_reg == wl_reg_reg) begin
          assert ((vrfw_mark & ~wl_hi_reg) == {VLENB{1'b0}});
          assert ((vrfw_mark & wl_wr_hi_reg) == {VLENB{1'b0}});
        end else begin
          assert (m_vrfw_reg == wl_reg_reg - 1'b1);
          assert ((vrfw_mark & ~wl_lo_reg) == {VLENB{1'b0}});
          assert ((vrfw_mark & wl_wr_lo_reg) == {VLENB{1'b0}});
        end
      end
      if (m_vrfw_valid && m_vrfw_reg[FILL_WATCH_BIT]) begin
        assert (!wf_done_reg && !wf_written_reg);
        assert (m_vrfw_be == wf_be_reg && m_vrfw_data == {VLEN{1'b1}});
      end
`endif

`ifdef CHECK_DBE
      // Registers 14 and 15 get only active bytes of the watched line below
      // its trap element, each once, and nothing from an errored line
      if (m_vrfw_valid && m_vrfw_reg == {3'b000, DBE_REG}) begin
        assert (wl_picked_reg && !wl_err_reg);
        assert ((m_vrfw_be & ~wl_pos_ok[VLENB+:VLENB]) == {VLENB{1'b0}});
        assert ((m_vrfw_be & wl_pos_wr_reg[VLENB+:VLENB]) == {VLENB{1'b0}});
      end
      if (m_vrfw_valid && m_vrfw_reg == {3'b000, DBE_REG - 4'd1}) begin
        assert (wl_picked_reg && !wl_err_reg);
        assert ((m_vrfw_be & ~wl_pos_ok[0+:VLENB]) == {VLENB{1'b0}});
        assert ((m_vrfw_be & wl_pos_wr_reg[0+:VLENB]) == {VLENB{1'b0}});
      end

      // At its completion every byte below the trap element is written, and
      // the trap names the lowest active element with a bad granule. Another
      // error of the pass may only lower it.
      if (cpl_valid && wl_live && cpl_t == wl_tag_reg && !wl_err_reg) begin
        assert (wl_pos_wr_reg == wl_pos_ok);
        if (wl_dbe && !other_err_reg[cpl_t]) begin
          if (fof_reg[cpl_t] && wl_trap_elem != {`OJV_ELEM_W{1'b0}}) begin
            assert (!cpl_trap && cpl_vl_valid && cpl_vl == wl_trap_elem);
          end else begin
            assert (cpl_trap && !cpl_vl_valid);
            assert (cpl_cause == `OJV_CAUSE_HW_ERROR && cpl_vstart == wl_trap_elem);
          end
        end
        if (wl_dbe && other_err_reg[cpl_t]) begin
          assert ((cpl_trap && cpl_vstart <= wl_trap_elem) ||
                  (cpl_vl_valid && cpl_vl <= wl_trap_elem));
        end
      end
`endif

`ifdef CHECK_PROGRESS
      // Completion within CPL_LIMIT cycles of pass end and last beat
      for (k = 0; k < NUM_TAGS; k = k + 1) begin
        assert (wait_reg[k] < CPL_LIMIT);
      end
`endif
    end
  end

endmodule
