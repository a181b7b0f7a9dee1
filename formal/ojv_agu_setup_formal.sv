// Formal harness of the element engine setup entries, at product size
`include "ojv_defs.vh"

module ojv_agu_setup_formal #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,

    // Pass from the AGU top
    input wire                       pass_valid,
    input wire [$clog2(NUM_OPS)-1:0] pass_ent,
    input wire [      `OJV_OP_W-1:0] pass_rec,
    input wire [    `OJV_ELEM_W-1:0] pass_limit,
    input wire                       pass_check,

    // Kill
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Port A, images and the fill generator
    input wire                        pa_req_grant,
    input wire [            VLEN-1:0] pa_rsp_data,
    input wire [            VLEN-1:0] img_rd_data,
    input wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,
    input wire                        lf_ready,

    // Walker: a read request, and the end of its pass in this cycle
    input wire                       walk_rd_ask,
    input wire                       walk_rd_store,
    input wire [    `OJV_PREG_W-1:0] walk_rd_reg,
    input wire [$clog2(NUM_OPS)-1:0] walk_rd_ent,
    input wire [                3:0] walk_rd_idx,
    input wire                       walk_rd_check,
    input wire [                1:0] walk_rd_buf,
    input wire                       walk_end
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam NGRAN = VLEN / `OJV_GRAN_W;
  localparam NENT = 3;
  localparam ID_W = 3;

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire                   rst_n = started_reg;

  // Walker model: it holds a pass from the cycle after head_load until a
  // cycle in which it raises walk_free, and drives that pass's ID on
  // walk_rd_id in every cycle, 0 after reset. It asks for reads only while it
  // holds a pass. When and why it ends a pass is free.
  reg                    walker_valid_reg;
  reg  [       ID_W-1:0] walker_id_reg;
  wire                   walk_free = !walker_valid_reg || walk_end;
  wire                   walk_rd_valid = walker_valid_reg && walk_rd_ask;

  // Design under test
  wire                   pass_take;
  wire                   pa_req_valid;
  wire [`OJV_PREG_W-1:0] pa_req_reg;
  wire                   img_rd_valid;
  wire [      ENT_W-1:0] img_rd_ent;
  wire [            3:0] img_rd_idx;
  wire                   img_err_valid;
  wire                   lf_valid;
  wire [  `OJV_OP_W-1:0] lf_rec;
  wire [       VLEN-1:0] lf_mask;
  wire [       ID_W-1:0] lf_id;
  wire                   walk_rd_grant;
  wire                   walk_land_valid;
  wire [       ID_W-1:0] walk_land_id;
  wire [            1:0] walk_land_buf;
  wire [       VLEN-1:0] walk_land_data;
  wire [      NGRAN-1:0] walk_land_bad;
  wire                   head_load;
  wire [       ID_W-1:0] head_id;
  wire [      ENT_W-1:0] head_ent;
  wire [  `OJV_OP_W-1:0] head_rec;
  wire [`OJV_ELEM_W-1:0] head_lim;
  wire [  `OJV_VA_W-1:0] head_stride;
  wire [  `OJV_VA_W-1:0] head_stride3;
  wire [       VLEN-1:0] head_mask;
  wire [       VLEN-1:0] head_idx;
  wire                   head_check;
  wire [      NGRAN-1:0] head_mask_bad;
  wire [      NGRAN-1:0] head_idx_bad;
  wire                   busy;

  ojv_agu_elem_setup #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .pass_valid     (pass_valid),
      .pass_take      (pass_take),
      .pass_ent       (pass_ent),
      .pass_rec       (pass_rec),
      .pass_limit     (pass_limit),
      .pass_check     (pass_check),
      .kill_valid     (kill_valid),
      .kill_ent       (kill_ent),
      .kill_mask      (kill_mask),
      .pa_req_valid   (pa_req_valid),
      .pa_req_reg     (pa_req_reg),
      .pa_req_grant   (pa_req_grant),
      .pa_rsp_data    (pa_rsp_data),
      .img_rd_valid   (img_rd_valid),
      .img_rd_ent     (img_rd_ent),
      .img_rd_idx     (img_rd_idx),
      .img_rd_data    (img_rd_data),
      .img_rd_bad     (img_rd_bad),
      .img_err_valid  (img_err_valid),
      .lf_valid       (lf_valid),
      .lf_ready       (lf_ready),
      .lf_rec         (lf_rec),
      .lf_mask        (lf_mask),
      .lf_id          (lf_id),
      .walk_rd_valid  (walk_rd_valid),
      .walk_rd_grant  (walk_rd_grant),
      .walk_rd_store  (walk_rd_store),
      .walk_rd_reg    (walk_rd_reg),
      .walk_rd_ent    (walk_rd_ent),
      .walk_rd_idx    (walk_rd_idx),
      .walk_rd_check  (walk_rd_check),
      .walk_rd_id     (walker_id_reg),
      .walk_rd_buf    (walk_rd_buf),
      .walk_land_valid(walk_land_valid),
      .walk_land_id   (walk_land_id),
      .walk_land_buf  (walk_land_buf),
      .walk_land_data (walk_land_data),
      .walk_land_bad  (walk_land_bad),
      .walk_free      (walk_free),
      .head_load      (head_load),
      .head_id        (head_id),
      .head_ent       (head_ent),
      .head_rec       (head_rec),
      .head_lim       (head_lim),
      .head_stride    (head_stride),
      .head_stride3   (head_stride3),
      .head_mask      (head_mask),
      .head_idx       (head_idx),
      .head_check     (head_check),
      .head_mask_bad  (head_mask_bad),
      .head_idx_bad   (head_idx_bad),
      .busy           (busy)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      walker_valid_reg <= 1'b0;
      walker_id_reg    <= {ID_W{1'b0}};
    end else begin
      walker_valid_reg <= head_load || (walker_valid_reg && !walk_end);
      if (head_load) walker_id_reg <= head_id;
    end
  end

  // Entries and landing, as ojv_agu_chk sees them
  wire    [     NENT-1:0] e_valid = u_setup.e_valid_reg;
  wire    [NENT*ID_W-1:0] e_id = u_setup.e_id_reg;
  wire    [     NENT-1:0] e_mask_req = u_setup.e_mask_req_reg;
  wire    [     NENT-1:0] e_mask_have = u_setup.e_mask_have_reg;
  wire    [     NENT-1:0] e_idx_req = u_setup.e_idx_req_reg;
  wire    [     NENT-1:0] e_idx_have = u_setup.e_idx_have_reg;
  wire                    land_valid = u_setup.land_valid;
  wire    [          1:0] land_own = u_setup.land_own;
  wire    [     ID_W-1:0] land_id = u_setup.land_id;

  integer                 i;
  integer                 j;

  // Every entry and the walker's pass hold their own ID
  reg                     ids_distinct;
  always @* begin
    ids_distinct = 1'b1;
    for (i = 0; i < NENT; i = i + 1) begin
      if (e_valid[i] && !walk_free && e_id[i*ID_W+:ID_W] == walker_id_reg) ids_distinct = 1'b0;
      for (j = i + 1; j < NENT; j = j + 1) begin
        if (e_valid[i] && e_valid[j] && e_id[i*ID_W+:ID_W] == e_id[j*ID_W+:ID_W]) begin
          ids_distinct = 1'b0;
        end
      end
    end
  end

  // A mask or index landing finds at most one entry, and that one waits for it
  reg       landing_owned;
  reg [1:0] land_hits;
  always @* begin
    landing_owned = 1'b1;
    land_hits = 2'd0;
    for (i = 0; i < NENT; i = i + 1) begin
      if (e_valid[i] && e_id[i*ID_W+:ID_W] == land_id) begin
        land_hits = land_hits + 2'd1;
        if (land_own == 2'd1 ? (!e_mask_req[i] || e_mask_have[i]) :
            (!e_idx_req[i] || e_idx_have[i])) begin
          landing_owned = 1'b0;
        end
      end
    end
    if (land_hits > 2'd1) landing_owned = 1'b0;
  end

`ifdef CHECK_REACH
  // Goals of the environment: passes taken while one pass stays in the walker
  // or in entry 0 without a load or kill, up to eight
  reg  [3:0] walker_takes_reg;
  reg  [3:0] entry_takes_reg;
  wire       entry_stays = e_valid[0] && !head_load && !u_setup.e_killed[0];
  always @(posedge clk) begin
    if (!rst_n || !walker_valid_reg || walk_end) begin
      walker_takes_reg <= 4'd0;
    end else if (pass_take && walker_takes_reg != 4'd8) begin
      walker_takes_reg <= walker_takes_reg + 4'd1;
    end
    if (!rst_n || !entry_stays) begin
      entry_takes_reg <= 4'd0;
    end else if (pass_take && entry_takes_reg != 4'd8) begin
      entry_takes_reg <= entry_takes_reg + 4'd1;
    end
  end
`endif

  always @* begin
    if (rst_n) begin
`ifdef CHECK_DISTINCT
      assert (ids_distinct);
`endif
`ifdef CHECK_LANDING
      if (land_valid && land_own != 2'd0) assert (landing_owned);
`endif
`ifdef CHECK_REACH
      // Each goal is asserted false, so its task fails where it is reached
      case (`REACH_GOAL)
        1: assert (walker_takes_reg != 4'd8);
        2: assert (entry_takes_reg != 4'd8);
        default: assert (1'b1);
      endcase
`endif
    end
  end

endmodule
