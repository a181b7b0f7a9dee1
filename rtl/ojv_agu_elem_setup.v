// Setup entries and operand reads of the AGU element engine
//
// We take a pass into one of three setup entries and read its mask and the
// index register of element VSTART through port A, or from st's images for a
// store, one read per cycle. The walker's own index reads go ahead of the
// entries, and every read lands two cycles later through the grant pipe. Entry
// 0 is offered to the fill generator and moves into the walker once its reads
// have landed.

`include "ojv_defs.vh"
module ojv_agu_elem_setup #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    // Pass from the AGU top
    input  wire                       pass_valid,
    output wire                       pass_take,
    input  wire [$clog2(NUM_OPS)-1:0] pass_ent,
    input  wire [      `OJV_OP_W-1:0] pass_rec,
    input  wire [    `OJV_ELEM_W-1:0] pass_limit,
    input  wire                       pass_check,

    // Kill
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Mask and index registers through the port-A arbiter
    output wire                   pa_req_valid,
    output wire [`OJV_PREG_W-1:0] pa_req_reg,
    input  wire                   pa_req_grant,
    input  wire [       VLEN-1:0] pa_rsp_data,

    // Mask and index images of list stores in st
    output wire                        img_rd_valid,
    output wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                 3:0] img_rd_idx,
    input  wire [            VLEN-1:0] img_rd_data,
    input  wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,
    output wire                        img_err_valid,

    // Fill generator
    output wire                 lf_valid,
    input  wire                 lf_ready,
    output wire [`OJV_OP_W-1:0] lf_rec,
    output wire [     VLEN-1:0] lf_mask,
    output wire [          2:0] lf_id,

    // Index read of the walker
    input  wire                        walk_rd_valid,
    output wire                        walk_rd_grant,
    input  wire                        walk_rd_store,
    input  wire [     `OJV_PREG_W-1:0] walk_rd_reg,
    input  wire [ $clog2(NUM_OPS)-1:0] walk_rd_ent,
    input  wire [                 3:0] walk_rd_idx,
    input  wire                        walk_rd_check,
    input  wire [                 2:0] walk_rd_id,
    input  wire [                 1:0] walk_rd_buf,
    output wire                        walk_land_valid,
    output wire [                 2:0] walk_land_id,
    output wire [                 1:0] walk_land_buf,
    output wire [            VLEN-1:0] walk_land_data,
    output wire [VLEN/`OJV_GRAN_W-1:0] walk_land_bad,

    // Entry 0 into the walker
    input  wire                        walk_free,
    output wire                        head_load,
    output wire [                 2:0] head_id,
    output wire [ $clog2(NUM_OPS)-1:0] head_ent,
    output wire [       `OJV_OP_W-1:0] head_rec,
    output wire [     `OJV_ELEM_W-1:0] head_lim,
    output wire [       `OJV_VA_W-1:0] head_stride,
    output wire [       `OJV_VA_W-1:0] head_stride3,
    output wire [            VLEN-1:0] head_mask,
    output wire [            VLEN-1:0] head_idx,
    output wire                        head_check,
    output wire [VLEN/`OJV_GRAN_W-1:0] head_mask_bad,
    output wire [VLEN/`OJV_GRAN_W-1:0] head_idx_bad,

    output wire busy
);

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam ENT_W = $clog2(NUM_OPS);
  localparam TAG_W = `OJV_TAG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam OP_W = `OJV_OP_W;
  localparam VA_W = `OJV_VA_W;
  localparam ID_W = 3;
  localparam NUM_IDS = 1 << ID_W;
  localparam NENT = 3;
  localparam IR_W = 4;
  localparam NGRAN = VLEN / `OJV_GRAN_W;

  // Grant pipe owners
  localparam OWN_WALK = 2'd0;
  localparam OWN_MASK = 2'd1;
  localparam OWN_IDX = 2'd2;

  integer i;
  integer n;

  function kill_hit;
    input kill_on;
    input [NUM_OPS-1:0] entries;
    input [`OJV_NUM_TAGS-1:0] tags;
    input store;
    input [ENT_W-1:0] ent;
    input [TAG_W-1:0] tag;
    begin
      kill_hit = kill_on & (store ? entries[ent] : tags[tag]);
    end
  endfunction

  // Index register that holds element vstart, as an offset from VS2
  function [IR_W-1:0] first_ir;
    input [ELEM_W-1:0] vstart;
    input [1:0] ieew;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LOGB+IR_W-1:0] bytes;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bytes = vstart[LOGB+IR_W-1:0] << ieew;
      first_ir = bytes[LOGB+IR_W-1:LOGB];
    end
  endfunction

  // Setup entries, oldest at 0
  reg  [       NENT-1:0] e_valid_reg;
  reg  [       NENT-1:0] e_valid_next;
  reg  [       NENT-1:0] e_prep_reg;
  reg  [       NENT-1:0] e_prep_next;
  reg  [       NENT-1:0] e_mask_req_reg;
  reg  [       NENT-1:0] e_mask_req_next;
  reg  [       NENT-1:0] e_mask_have_reg;
  reg  [       NENT-1:0] e_mask_have_next;
  reg  [       NENT-1:0] e_idx_req_reg;
  reg  [       NENT-1:0] e_idx_req_next;
  reg  [       NENT-1:0] e_idx_have_reg;
  reg  [       NENT-1:0] e_idx_have_next;
  reg  [       NENT-1:0] e_lf_done_reg;
  reg  [       NENT-1:0] e_lf_done_next;
  reg  [  NENT*ID_W-1:0] e_id_reg;
  reg  [  NENT*ID_W-1:0] e_id_next;
  reg  [  NENT*OP_W-1:0] e_rec_reg;
  reg  [  NENT*OP_W-1:0] e_rec_next;
  reg  [ NENT*ENT_W-1:0] e_ent_reg;
  reg  [ NENT*ENT_W-1:0] e_ent_next;
  reg  [NENT*ELEM_W-1:0] e_lim_reg;
  reg  [NENT*ELEM_W-1:0] e_lim_next;
  reg  [  NENT*VA_W-1:0] e_stride_reg;
  reg  [  NENT*VA_W-1:0] e_stride_next;
  reg  [  NENT*VA_W-1:0] e_stride3_reg;
  reg  [  NENT*VA_W-1:0] e_stride3_next;
  reg  [  NENT*VLEN-1:0] e_mask_reg;
  reg  [  NENT*VLEN-1:0] e_mask_next;
  reg  [  NENT*VLEN-1:0] e_idx_reg;
  reg  [  NENT*VLEN-1:0] e_idx_next;
  reg  [       NENT-1:0] e_check_reg;
  reg  [       NENT-1:0] e_check_next;
  reg  [ NENT*NGRAN-1:0] e_mask_bad_reg;
  reg  [ NENT*NGRAN-1:0] e_mask_bad_next;
  reg  [ NENT*NGRAN-1:0] e_idx_bad_reg;
  reg  [ NENT*NGRAN-1:0] e_idx_bad_next;

  reg  [    NUM_IDS-1:0] id_used;
  reg  [       ID_W-1:0] take_id;
  reg  [       ID_W-1:0] lf_id_reg;
  reg  [       ID_W-1:0] lf_id_next;

  // Stride times three, one cycle after the take
  reg                    prep_valid_reg;
  reg                    prep_valid_next;
  reg  [       ID_W-1:0] prep_id_reg;
  reg  [       ID_W-1:0] prep_id_next;
  reg  [       VA_W-1:0] prep_stride_reg;
  reg  [       VA_W-1:0] prep_stride_next;

  // Port-A grant pipe
  reg  [            1:0] gp_valid_reg;
  reg  [            1:0] gp_valid_next;
  reg  [            3:0] gp_own_reg;
  reg  [            3:0] gp_own_next;
  reg  [     2*ID_W-1:0] gp_id_reg;
  reg  [     2*ID_W-1:0] gp_id_next;
  reg  [            3:0] gp_ir_reg;
  reg  [            3:0] gp_ir_next;
  reg  [            1:0] gp_img_reg;
  reg  [            1:0] gp_img_next;
  reg  [            1:0] gp_check_reg;
  reg  [            1:0] gp_check_next;

  // Image error report
  reg                    img_err_reg;
  reg                    img_err_next;

  // Kills
  reg  [       NENT-1:0] e_killed;
  reg                    kill_store;
  reg  [      TAG_W-1:0] kill_tag;
  wire                   pass_killed;

  always @* begin
    for (i = 0; i < NENT; i = i + 1) begin
      kill_store = e_rec_reg[i*OP_W+`OJV_OP_STORE];
      kill_tag = e_rec_reg[i*OP_W+:TAG_W];
      e_killed[i] = e_valid_reg[i] & kill_hit(kill_valid, kill_ent, kill_mask, kill_store,
                                              e_ent_reg[i*ENT_W+:ENT_W], kill_tag);
    end
  end

  assign pass_killed = kill_hit(
      kill_valid, kill_ent, kill_mask, pass_rec[`OJV_OP_STORE], pass_ent, pass_rec[`OJV_OP_TAG]
  );

  // Take into the first free entry
  wire entry_free;
  wire [VA_W-1:0] take_stride;
  wire [3:0] take_fields;

  assign entry_free = ~(&e_valid_reg);
  assign pass_take = rst_n & pass_valid & ~pass_killed & entry_free;
  assign take_fields = {1'b0, pass_rec[`OJV_OP_NF]} + 4'd1;
  assign take_stride = (pass_rec[`OJV_OP_MOP] == `OJV_MOP_STRIDE) ? pass_rec[`OJV_OP_STRIDE] :
      ({{(VA_W - 4) {1'b0}}, take_fields} << pass_rec[`OJV_OP_EEW]);

  // Entry reads: mask first, then the first index register
  reg [NENT-1:0] e_need_mask;
  reg [NENT-1:0] e_need_idx;
  reg [NENT-1:0] e_ask;
  reg ask_found;
  reg [1:0] ask_ent;
  reg ask_mask;
  reg [PREG_W-1:0] ask_reg;
  // Records are read in part only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [OP_W-1:0] ask_rec;
  reg [OP_W-1:0] need_rec;
  reg [1:0] need_mop;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (i = 0; i < NENT; i = i + 1) begin
      need_rec = e_rec_reg[i*OP_W+:OP_W];
      e_need_mask[i] = ~need_rec[`OJV_OP_VM];
      need_mop = need_rec[`OJV_OP_MOP];
      e_need_idx[i] = need_mop[0];
      e_ask[i] = e_valid_reg[i] & ~e_killed[i] &
          ((e_need_mask[i] & ~e_mask_req_reg[i]) | (e_need_idx[i] & ~e_idx_req_reg[i]));
    end
    ask_found = 1'b0;
    ask_ent   = 2'd0;
    for (i = NENT - 1; i >= 0; i = i - 1) begin
      if (e_ask[i]) begin
        ask_found = 1'b1;
        ask_ent   = i[1:0];
      end
    end
    ask_rec = e_rec_reg[ask_ent*OP_W+:OP_W];
    ask_mask = e_need_mask[ask_ent] & ~e_mask_req_reg[ask_ent];
    ask_reg = ask_mask ? ask_rec[`OJV_OP_VMASK] :
        ask_rec[`OJV_OP_VS2] +
        {{(PREG_W - IR_W) {1'b0}}, first_ir(ask_rec[`OJV_OP_VSTART], ask_rec[`OJV_OP_IEEW])};
  end

  // A store reads its captured images in st instead of the VRF. The image
  // read always goes ahead and lands two cycles later, like a port-A grant.
  wire req_img;
  wire req_grant;

  assign req_img = walk_rd_valid ? walk_rd_store : ask_rec[`OJV_OP_STORE];
  assign req_grant = req_img | pa_req_grant;
  assign pa_req_valid = rst_n & (walk_rd_valid | ask_found) & ~req_img;
  assign pa_req_reg = walk_rd_valid ? walk_rd_reg : ask_reg;
  assign img_rd_valid = rst_n & (walk_rd_valid | ask_found) & req_img;
  assign img_rd_ent = walk_rd_valid ? walk_rd_ent : e_ent_reg[ask_ent*ENT_W+:ENT_W];
  assign img_rd_idx = walk_rd_valid ? walk_rd_idx :
      ask_mask ? 4'd0 :
      {3'b000, ~ask_rec[`OJV_OP_VM]} + first_ir(
      ask_rec[`OJV_OP_VSTART], ask_rec[`OJV_OP_IEEW]
  );
  assign walk_rd_grant = req_grant;

  // Fill generator start and walker load from entry 0
  wire [OP_W-1:0] e0_rec;
  wire e0_store;
  wire lf_fire;
  wire e0_ready;

  assign e0_rec = e_rec_reg[OP_W-1:0];
  assign e0_store = e0_rec[`OJV_OP_STORE];
  assign lf_valid = e_valid_reg[0] & ~e_killed[0] & ~e0_store & ~e_lf_done_reg[0] &
      (~e_need_mask[0] | e_mask_have_reg[0]);
  assign lf_rec = e0_rec;
  assign lf_mask = e_mask_reg[VLEN-1:0];
  assign lf_fire = lf_valid & lf_ready;
  assign e0_ready = e_valid_reg[0] & ~e_killed[0] & e_prep_reg[0] &
      (~e_need_mask[0] | e_mask_have_reg[0]) & (~e_need_idx[0] | e_idx_have_reg[0]);
  assign head_load = e0_ready & walk_free & (e0_store | e_lf_done_reg[0] | lf_fire);

  // Landing of port-A data two cycles after the grant
  wire land_valid;
  wire [1:0] land_own;
  wire [ID_W-1:0] land_id;
  wire [VLEN-1:0] land_data;
  wire [NGRAN-1:0] land_bad;

  assign land_valid = gp_valid_reg[1];
  assign land_own = gp_own_reg[3:2];
  assign land_id = gp_id_reg[2*ID_W-1:ID_W];
  assign land_data = gp_img_reg[1] ? img_rd_data : pa_rsp_data;
  assign land_bad = gp_img_reg[1] ? img_rd_bad : {NGRAN{1'b0}};

  assign walk_land_valid = land_valid & (land_own == OWN_WALK);
  assign walk_land_id = land_id;
  assign walk_land_buf = gp_ir_reg[3:2];
  assign walk_land_data = land_data;
  assign walk_land_bad = land_bad;

  // An entry can wait behind a long walk while the passes behind it are taken
  // and killed, so a new pass gets an ID that no entry, landing, stride
  // preparation or walker pass holds, never the next one in turn. At most six
  // are held at a take.
  always @* begin
    id_used = {NUM_IDS{1'b0}};
    for (i = 0; i < NENT; i = i + 1) begin
      if (e_valid_reg[i]) begin
        id_used[e_id_reg[i*ID_W+:ID_W]] = 1'b1;
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (gp_valid_reg[i]) begin
        id_used[gp_id_reg[i*ID_W+:ID_W]] = 1'b1;
      end
    end
    if (prep_valid_reg) begin
      id_used[prep_id_reg] = 1'b1;
    end
    // The walker drives its pass ID on walk_rd_id in every cycle
    if (~walk_free | walk_rd_valid) begin
      id_used[walk_rd_id] = 1'b1;
    end
    take_id = {ID_W{1'b0}};
    for (i = NUM_IDS - 1; i >= 0; i = i - 1) begin
      if (~id_used[i]) begin
        take_id = i[ID_W-1:0];
      end
    end
  end

  // Next state
  reg [NENT-1:0] keep;

  always @* begin
    lf_id_next = lf_fire ? e_id_reg[ID_W-1:0] : lf_id_reg;

    // Stride times three for the entry taken last cycle
    prep_valid_next = pass_take;
    prep_id_next = take_id;
    prep_stride_next = pass_take ? take_stride : prep_stride_reg;

    // Grant pipe
    gp_valid_next = {gp_valid_reg[0], (pa_req_valid & pa_req_grant) | img_rd_valid};
    gp_img_next = {gp_img_reg[0], req_img};
    gp_check_next = {gp_check_reg[0], walk_rd_valid ? walk_rd_check : e_check_reg[ask_ent]};
    gp_own_next = {gp_own_reg[1:0], walk_rd_valid ? OWN_WALK : (ask_mask ? OWN_MASK : OWN_IDX)};
    gp_id_next = {gp_id_reg[ID_W-1:0], walk_rd_valid ? walk_rd_id : e_id_reg[ask_ent*ID_W+:ID_W]};
    gp_ir_next = {gp_ir_reg[1:0], walk_rd_buf};

    // Entries: updates in place, then the survivors move to the front
    e_valid_next = e_valid_reg & ~e_killed;
    e_prep_next = e_prep_reg;
    e_mask_req_next = e_mask_req_reg;
    e_mask_have_next = e_mask_have_reg;
    e_idx_req_next = e_idx_req_reg;
    e_idx_have_next = e_idx_have_reg;
    e_lf_done_next = e_lf_done_reg;
    e_stride3_next = e_stride3_reg;
    e_mask_next = e_mask_reg;
    e_idx_next = e_idx_reg;
    e_check_next = e_check_reg;
    e_mask_bad_next = e_mask_bad_reg;
    e_idx_bad_next = e_idx_bad_reg;
    if (lf_fire) begin
      e_lf_done_next[0] = 1'b1;
    end
    if (head_load) begin
      e_valid_next[0] = 1'b0;
    end
    if ((walk_rd_valid | ask_found) && req_grant && !walk_rd_valid) begin
      if (ask_mask) begin
        e_mask_req_next[ask_ent] = 1'b1;
      end else begin
        e_idx_req_next[ask_ent] = 1'b1;
      end
    end
    for (i = 0; i < NENT; i = i + 1) begin
      if (land_valid && (land_own != OWN_WALK) && (e_id_reg[i*ID_W+:ID_W] == land_id)) begin
        if (land_own == OWN_MASK) begin
          e_mask_have_next[i] = 1'b1;
          e_mask_next[i*VLEN+:VLEN] = land_data;
          e_mask_bad_next[i*NGRAN+:NGRAN] = land_bad;
        end else begin
          e_idx_have_next[i] = 1'b1;
          e_idx_next[i*VLEN+:VLEN] = land_data;
          e_idx_bad_next[i*NGRAN+:NGRAN] = land_bad;
        end
      end
      if (prep_valid_reg && (e_id_reg[i*ID_W+:ID_W] == prep_id_reg)) begin
        e_prep_next[i] = 1'b1;
        e_stride3_next[i*VA_W+:VA_W] = prep_stride_reg + {prep_stride_reg[VA_W-2:0], 1'b0};
      end
    end

    keep = e_valid_next;
    e_valid_next = {NENT{1'b0}};
    e_id_next = e_id_reg;
    e_rec_next = e_rec_reg;
    e_ent_next = e_ent_reg;
    e_lim_next = e_lim_reg;
    e_stride_next = e_stride_reg;
    n = 0;
    for (i = 0; i < NENT; i = i + 1) begin
      if (keep[i]) begin
        e_valid_next[n] = 1'b1;
        e_prep_next[n] = e_prep_next[i];
        e_mask_req_next[n] = e_mask_req_next[i];
        e_mask_have_next[n] = e_mask_have_next[i];
        e_idx_req_next[n] = e_idx_req_next[i];
        e_idx_have_next[n] = e_idx_have_next[i];
        e_lf_done_next[n] = e_lf_done_next[i];
        e_id_next[n*ID_W+:ID_W] = e_id_reg[i*ID_W+:ID_W];
        e_rec_next[n*OP_W+:OP_W] = e_rec_reg[i*OP_W+:OP_W];
        e_ent_next[n*ENT_W+:ENT_W] = e_ent_reg[i*ENT_W+:ENT_W];
        e_lim_next[n*ELEM_W+:ELEM_W] = e_lim_reg[i*ELEM_W+:ELEM_W];
        e_stride_next[n*VA_W+:VA_W] = e_stride_reg[i*VA_W+:VA_W];
        e_stride3_next[n*VA_W+:VA_W] = e_stride3_next[i*VA_W+:VA_W];
        e_mask_next[n*VLEN+:VLEN] = e_mask_next[i*VLEN+:VLEN];
        e_idx_next[n*VLEN+:VLEN] = e_idx_next[i*VLEN+:VLEN];
        e_check_next[n] = e_check_reg[i];
        e_mask_bad_next[n*NGRAN+:NGRAN] = e_mask_bad_next[i*NGRAN+:NGRAN];
        e_idx_bad_next[n*NGRAN+:NGRAN] = e_idx_bad_next[i*NGRAN+:NGRAN];
        n = n + 1;
      end
    end
    if (pass_take) begin
      e_valid_next[n] = 1'b1;
      e_prep_next[n] = 1'b0;
      e_mask_req_next[n] = 1'b0;
      e_mask_have_next[n] = 1'b0;
      e_idx_req_next[n] = 1'b0;
      e_idx_have_next[n] = 1'b0;
      e_lf_done_next[n] = 1'b0;
      e_id_next[n*ID_W+:ID_W] = take_id;
      e_rec_next[n*OP_W+:OP_W] = pass_rec;
      e_ent_next[n*ENT_W+:ENT_W] = pass_ent;
      e_lim_next[n*ELEM_W+:ELEM_W] = (pass_rec[`OJV_OP_STORE] &&
          (pass_limit < pass_rec[`OJV_OP_EVL])) ? pass_limit : pass_rec[`OJV_OP_EVL];
      e_stride_next[n*VA_W+:VA_W] = take_stride;
      e_check_next[n] = pass_check;
    end

    // Only the image reads of a perform pass are reported; a check pass
    // traps on the poisoned element instead
    img_err_next = land_valid & gp_img_reg[1] & ~gp_check_reg[1] & (|img_rd_bad);
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg     <= {NENT{1'b0}};
      e_prep_reg      <= {NENT{1'b0}};
      e_mask_req_reg  <= {NENT{1'b0}};
      e_mask_have_reg <= {NENT{1'b0}};
      e_idx_req_reg   <= {NENT{1'b0}};
      e_idx_have_reg  <= {NENT{1'b0}};
      e_lf_done_reg   <= {NENT{1'b0}};
      e_id_reg        <= {NENT * ID_W{1'b0}};
      lf_id_reg       <= {ID_W{1'b0}};
      prep_valid_reg  <= 1'b0;
      prep_id_reg     <= {ID_W{1'b0}};
      gp_valid_reg    <= 2'b00;
      gp_own_reg      <= 4'd0;
      gp_id_reg       <= {2 * ID_W{1'b0}};
      gp_ir_reg       <= 4'd0;
      gp_img_reg      <= 2'b00;
      gp_check_reg    <= 2'b00;
      img_err_reg     <= 1'b0;
    end else begin
      e_valid_reg     <= e_valid_next;
      e_prep_reg      <= e_prep_next;
      e_mask_req_reg  <= e_mask_req_next;
      e_mask_have_reg <= e_mask_have_next;
      e_idx_req_reg   <= e_idx_req_next;
      e_idx_have_reg  <= e_idx_have_next;
      e_lf_done_reg   <= e_lf_done_next;
      e_id_reg        <= e_id_next;
      lf_id_reg       <= lf_id_next;
      prep_valid_reg  <= prep_valid_next;
      prep_id_reg     <= prep_id_next;
      gp_valid_reg    <= gp_valid_next;
      gp_own_reg      <= gp_own_next;
      gp_id_reg       <= gp_id_next;
      gp_ir_reg       <= gp_ir_next;
      gp_img_reg      <= gp_img_next;
      gp_check_reg    <= gp_check_next;
      img_err_reg     <= img_err_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    e_rec_reg       <= e_rec_next;
    e_ent_reg       <= e_ent_next;
    e_lim_reg       <= e_lim_next;
    e_stride_reg    <= e_stride_next;
    e_stride3_reg   <= e_stride3_next;
    e_mask_reg      <= e_mask_next;
    e_idx_reg       <= e_idx_next;
    e_check_reg     <= e_check_next;
    e_mask_bad_reg  <= e_mask_bad_next;
    e_idx_bad_reg   <= e_idx_bad_next;
    prep_stride_reg <= prep_stride_next;
  end

  // Entry 0 as the walker loads it
  assign head_id = e_id_reg[ID_W-1:0];
  assign head_ent = e_ent_reg[ENT_W-1:0];
  assign head_rec = e0_rec;
  assign head_lim = e_lim_reg[ELEM_W-1:0];
  assign head_stride = e_stride_reg[VA_W-1:0];
  assign head_stride3 = e_stride3_reg[VA_W-1:0];
  assign head_mask = e_mask_reg[VLEN-1:0];
  assign head_idx = e_idx_reg[VLEN-1:0];
  assign head_check = e_check_reg[0];
  assign head_mask_bad = e_mask_bad_reg[NGRAN-1:0];
  assign head_idx_bad = e_idx_bad_reg[NGRAN-1:0];

  assign lf_id = lf_id_reg;
  assign img_err_valid = img_err_reg;
  assign busy = |e_valid_reg;

endmodule
