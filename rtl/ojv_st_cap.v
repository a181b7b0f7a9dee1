// Store operand capture and buffer bookkeeping
//
// We reserve data slots and operand images by count when ord accepts a store,
// and pick the actual slot or image number from a free bitmap only when its
// VRF read is issued, one register per cycle on each port in reservation order.
// Data registers come through port B, mask and index registers through the
// AGU's port-A arbiter, and the mask also feeds a two-stage search for the
// first active element below and above the page split.
`include "ojv_defs.vh"

module ojv_st_cap #(
    parameter VLEN      = 512,
    parameter NUM_OPS   = 8,
    parameter NUM_SLOTS = 32,
    parameter NUM_IMGS  = 16
) (
    input wire clk,
    input wire rst_n,

    input wire               kill_valid,
    input wire [NUM_OPS-1:0] kill_ent,

    output wire [$clog2(NUM_SLOTS):0] st_free_slots,
    output wire [ $clog2(NUM_IMGS):0] st_free_imgs,

    input wire                       st_alloc_valid,
    input wire [$clog2(NUM_OPS)-1:0] st_alloc_ent,
    // The record also carries fields that only ord and the AGU use
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `OJV_OP_W-1:0] st_alloc_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `OJV_ELEM_W-1:0] st_alloc_split,

    output wire                       cap_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] cap_done_ent,
    output wire                       cap_lo_valid,
    output wire [    `OJV_ELEM_W-1:0] cap_lo,
    output wire                       cap_hi_valid,
    output wire [    `OJV_ELEM_W-1:0] cap_hi,

    output wire                   m_vrfb_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfb_reg,

    output wire                   pa_st_req_valid,
    input  wire                   pa_st_req_ready,
    output wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    input  wire                   pa_st_rsp_valid,
    input  wire [       VLEN-1:0] s_vrfa_data,

    // Data slot and image RAM writes (data comes from the VRF ports)
    output wire                         slot_wr_en,
    output wire [$clog2(NUM_SLOTS)-1:0] slot_wr_addr,
    output wire                         img_wr_en,
    output wire [ $clog2(NUM_IMGS)-1:0] img_wr_addr,

    // Image reads for the AGU
    input  wire                        img_rd_valid,
    input  wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    input  wire [                 3:0] img_rd_idx,
    output wire                        img_ram_rd_en,
    output wire [$clog2(NUM_IMGS)-1:0] img_ram_rd_addr,

    // Slot lookup and release for line assembly
    input  wire [    $clog2(NUM_OPS)-1:0] lk_ent,
    output wire [8*$clog2(NUM_SLOTS)-1:0] lk_row,
    input  wire                           end_free_valid,
    input  wire [    $clog2(NUM_OPS)-1:0] end_free_ent,
    input  wire                           rd_free_valid,
    input  wire [    $clog2(NUM_OPS)-1:0] rd_free_ent,
    input  wire [  $clog2(NUM_SLOTS)-1:0] rd_free_slot,

    output wire cap_idle
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam IMG_W = $clog2(NUM_IMGS);
  localparam SCNT_W = SLOT_W + 1;
  localparam ICNT_W = IMG_W + 1;
  localparam MAX_REGS = 8;
  localparam MAX_IMGS = 9;
  localparam CNT_W = 4;
  localparam BIT_W = $clog2(VLEN);
  localparam PQ_DEPTH = 4;
  localparam PQ_W = 2;
  localparam [CNT_W-1:0] ONE = 4'd1;

  // Per-entry operands of the store
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vd_reg;
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vd_next;
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vmask_reg;
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vmask_next;
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vs2_reg;
  reg     [    NUM_OPS*`OJV_PREG_W-1:0] vs2_next;
  reg     [                NUM_OPS-1:0] masked_reg;
  reg     [                NUM_OPS-1:0] masked_next;
  reg     [                NUM_OPS-1:0] contig_reg;
  reg     [                NUM_OPS-1:0] contig_next;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] vstart_reg;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] vstart_next;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] evl_reg;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] evl_next;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] split_reg;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] split_next;

  // Per-entry capture progress
  reg     [          NUM_OPS*CNT_W-1:0] data_left_reg;
  reg     [          NUM_OPS*CNT_W-1:0] data_left_next;
  reg     [          NUM_OPS*CNT_W-1:0] data_idx_reg;
  reg     [          NUM_OPS*CNT_W-1:0] data_idx_next;
  reg     [          NUM_OPS*CNT_W-1:0] img_left_reg;
  reg     [          NUM_OPS*CNT_W-1:0] img_left_next;
  reg     [          NUM_OPS*CNT_W-1:0] img_idx_reg;
  reg     [          NUM_OPS*CNT_W-1:0] img_idx_next;
  reg     [                NUM_OPS-1:0] cap_wait_reg;
  reg     [                NUM_OPS-1:0] cap_wait_next;
  reg     [                NUM_OPS-1:0] data_done_reg;
  reg     [                NUM_OPS-1:0] data_done_next;
  reg     [                NUM_OPS-1:0] img_done_reg;
  reg     [                NUM_OPS-1:0] img_done_next;
  reg     [                NUM_OPS-1:0] scan_done_reg;
  reg     [                NUM_OPS-1:0] scan_done_next;
  reg     [                NUM_OPS-1:0] lo_valid_reg;
  reg     [                NUM_OPS-1:0] lo_valid_next;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] lo_reg;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] lo_next;
  reg     [                NUM_OPS-1:0] hi_valid_reg;
  reg     [                NUM_OPS-1:0] hi_valid_next;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] hi_reg;
  reg     [    NUM_OPS*`OJV_ELEM_W-1:0] hi_next;

  // Capture order: older_reg[i*NUM_OPS+j] is set when entry j was reserved before i
  reg     [        NUM_OPS*NUM_OPS-1:0] older_reg;
  reg     [        NUM_OPS*NUM_OPS-1:0] older_next;

  // Reservations, ownership and maps
  reg     [          NUM_OPS*CNT_W-1:0] resv_slots_reg;
  reg     [          NUM_OPS*CNT_W-1:0] resv_slots_next;
  reg     [          NUM_OPS*CNT_W-1:0] resv_imgs_reg;
  reg     [          NUM_OPS*CNT_W-1:0] resv_imgs_next;
  reg     [      NUM_OPS*NUM_SLOTS-1:0] own_slots_reg;
  reg     [      NUM_OPS*NUM_SLOTS-1:0] own_slots_next;
  reg     [       NUM_OPS*NUM_IMGS-1:0] own_imgs_reg;
  reg     [       NUM_OPS*NUM_IMGS-1:0] own_imgs_next;
  reg     [NUM_OPS*MAX_REGS*SLOT_W-1:0] slot_map_reg;
  reg     [NUM_OPS*MAX_REGS*SLOT_W-1:0] slot_map_next;
  reg     [ NUM_OPS*MAX_IMGS*IMG_W-1:0] img_map_reg;
  reg     [ NUM_OPS*MAX_IMGS*IMG_W-1:0] img_map_next;

  // Free bitmaps and unreserved counts
  reg     [              NUM_SLOTS-1:0] free_slots_reg;
  reg     [              NUM_SLOTS-1:0] free_slots_next;
  reg     [               NUM_IMGS-1:0] free_imgs_reg;
  reg     [               NUM_IMGS-1:0] free_imgs_next;
  reg     [                 SCNT_W-1:0] slot_cnt_reg;
  reg     [                 SCNT_W-1:0] slot_cnt_next;
  reg     [                 ICNT_W-1:0] img_cnt_reg;
  reg     [                 ICNT_W-1:0] img_cnt_next;

  // Port B pipe: request, +1, data
  reg     [                        2:0] pb_valid_reg;
  reg     [                        2:0] pb_valid_next;
  reg     [               3*SLOT_W-1:0] pb_slot_reg;
  reg     [               3*SLOT_W-1:0] pb_slot_next;
  reg     [                3*ENT_W-1:0] pb_ent_reg;
  reg     [                3*ENT_W-1:0] pb_ent_next;
  reg     [                        2:0] pb_last_reg;
  reg     [                        2:0] pb_last_next;
  reg     [            `OJV_PREG_W-1:0] pb_vreg_reg;
  reg     [            `OJV_PREG_W-1:0] pb_vreg_next;

  // Port A request held until the arbiter takes it
  reg                                   pa_valid_reg;
  reg                                   pa_valid_next;
  reg     [            `OJV_PREG_W-1:0] pa_vreg_reg;
  reg     [            `OJV_PREG_W-1:0] pa_vreg_next;
  reg     [                  ENT_W-1:0] pa_ent_reg;
  reg     [                  ENT_W-1:0] pa_ent_next;
  reg     [                  IMG_W-1:0] pa_img_reg;
  reg     [                  IMG_W-1:0] pa_img_next;
  reg                                   pa_last_reg;
  reg                                   pa_last_next;
  reg                                   pa_mask_reg;
  reg                                   pa_mask_next;

  // Port A responses still due, in request order
  reg     [         PQ_DEPTH*ENT_W-1:0] pq_ent_reg;
  reg     [         PQ_DEPTH*ENT_W-1:0] pq_ent_next;
  reg     [         PQ_DEPTH*IMG_W-1:0] pq_img_reg;
  reg     [         PQ_DEPTH*IMG_W-1:0] pq_img_next;
  reg     [               PQ_DEPTH-1:0] pq_last_reg;
  reg     [               PQ_DEPTH-1:0] pq_last_next;
  reg     [               PQ_DEPTH-1:0] pq_mask_reg;
  reg     [               PQ_DEPTH-1:0] pq_mask_next;
  reg     [               PQ_DEPTH-1:0] pq_drop_reg;
  reg     [               PQ_DEPTH-1:0] pq_drop_next;
  reg     [                   PQ_W-1:0] pq_head_reg;
  reg     [                   PQ_W-1:0] pq_head_next;
  reg     [                   PQ_W-1:0] pq_tail_reg;
  reg     [                   PQ_W-1:0] pq_tail_next;
  reg     [                     PQ_W:0] pq_count_reg;
  reg     [                     PQ_W:0] pq_count_next;

  // Mask search: active vectors, then first set bits
  reg                                   sa_valid_reg;
  reg                                   sa_valid_next;
  reg     [                  ENT_W-1:0] sa_ent_reg;
  reg     [                  ENT_W-1:0] sa_ent_next;
  reg     [                   VLEN-1:0] sa_lo_vec_reg;
  reg     [                   VLEN-1:0] sa_lo_vec_next;
  reg     [                   VLEN-1:0] sa_hi_vec_reg;
  reg     [                   VLEN-1:0] sa_hi_vec_next;
  reg                                   sb_valid_reg;
  reg                                   sb_valid_next;
  reg     [                  ENT_W-1:0] sb_ent_reg;
  reg     [                  ENT_W-1:0] sb_ent_next;
  reg                                   sb_lo_valid_reg;
  reg                                   sb_lo_valid_next;
  reg     [                  BIT_W-1:0] sb_lo_reg;
  reg     [                  BIT_W-1:0] sb_lo_next;
  reg                                   sb_hi_valid_reg;
  reg                                   sb_hi_valid_next;
  reg     [                  BIT_W-1:0] sb_hi_reg;
  reg     [                  BIT_W-1:0] sb_hi_next;

  // Capture-done output
  reg                                   cd_valid_reg;
  reg                                   cd_valid_next;
  reg     [                  ENT_W-1:0] cd_ent_reg;
  reg     [                  ENT_W-1:0] cd_ent_next;
  reg                                   cd_lo_valid_reg;
  reg                                   cd_lo_valid_next;
  reg     [            `OJV_ELEM_W-1:0] cd_lo_reg;
  reg     [            `OJV_ELEM_W-1:0] cd_lo_next;
  reg                                   cd_hi_valid_reg;
  reg                                   cd_hi_valid_next;
  reg     [            `OJV_ELEM_W-1:0] cd_hi_reg;
  reg     [            `OJV_ELEM_W-1:0] cd_hi_next;

  // Combinational helpers
  reg     [                NUM_OPS-1:0] killed;
  reg     [                NUM_OPS-1:0] release_set;
  reg                                   early_free;
  reg     [                NUM_OPS-1:0] data_cand;
  reg     [                NUM_OPS-1:0] img_cand;
  reg     [                NUM_OPS-1:0] done_cand;
  reg                                   data_sel_valid;
  reg     [                  ENT_W-1:0] data_sel;
  reg                                   img_sel_valid;
  reg     [                  ENT_W-1:0] img_sel;
  reg                                   done_sel_valid;
  reg     [                  ENT_W-1:0] done_sel;
  reg                                   free_slot_valid;
  reg     [                 SLOT_W-1:0] free_slot;
  reg                                   free_img_valid;
  reg     [                  IMG_W-1:0] free_img;
  reg     [                 SCNT_W-1:0] slots_back;
  reg     [                 ICNT_W-1:0] imgs_back;
  reg                                   data_claim;
  reg                                   img_claim;
  reg                                   pa_take;
  reg                                   pa_load;
  reg                                   pq_pop_live;
  reg     [                  ENT_W-1:0] pq_head_ent;
  reg     [                   VLEN-1:0] therm_start;
  reg     [                   VLEN-1:0] therm_evl;
  reg     [                   VLEN-1:0] therm_split;
  reg     [            `OJV_PREG_W-1:0] img_src;
  reg     [                  CNT_W-1:0] cur_idx;
  reg     [                  CNT_W-1:0] cur_left;
  reg                                   alloc_live;
  reg     [                  ENT_W-1:0] alloc_ent;
  reg     [                  CNT_W-1:0] alloc_nregs;
  reg     [                  CNT_W-1:0] alloc_nimg;
  reg                                   alloc_masked;
  integer                               i;
  integer                               j;

  function automatic [BIT_W:0] first_set;
    input [VLEN-1:0] vec;
    integer k;
    begin
      first_set = {(BIT_W + 1) {1'b0}};
      for (k = VLEN - 1; k >= 0; k = k - 1) begin
        if (vec[k]) begin
          first_set = {1'b1, k[BIT_W-1:0]};
        end
      end
    end
  endfunction

  // Reservation inputs
  always @* begin
    alloc_ent    = st_alloc_ent;
    alloc_live   = st_alloc_valid & ~(kill_valid & kill_ent[st_alloc_ent]);
    alloc_nregs  = st_alloc_rec[`OJV_OP_NREGS];
    alloc_nimg   = st_alloc_rec[`OJV_OP_NIMG];
    alloc_masked = ~st_alloc_rec[`OJV_OP_VM];
  end

  // Oldest candidates and free picks
  always @* begin
    killed = kill_valid ? kill_ent : {NUM_OPS{1'b0}};
    release_set = killed;
    if (end_free_valid) begin
      release_set[end_free_ent] = 1'b1;
    end

    // A contiguous store reads each of its slots once, in order, during its
    // perform pass, so a slot is free again as soon as it has been read. The
    // whole reservation goes back at the first read: the store is committed
    // and its pass cannot stall on capture, so the next store may reserve now
    // and capture into the slots as they come free. List stores may read a
    // slot for many lines, so they keep theirs to the end of the pass.
    early_free = rd_free_valid & contig_reg[rd_free_ent] & ~release_set[rd_free_ent];

    for (i = 0; i < NUM_OPS; i = i + 1) begin
      data_cand[i] = (data_left_reg[i*CNT_W+:CNT_W] != {CNT_W{1'b0}}) & ~killed[i];
      img_cand[i] = (img_left_reg[i*CNT_W+:CNT_W] != {CNT_W{1'b0}}) & ~killed[i];
      done_cand[i] = cap_wait_reg[i] & data_done_reg[i] & img_done_reg[i] & scan_done_reg[i] &
          ~killed[i];
    end

    data_sel_valid = 1'b0;
    data_sel       = {ENT_W{1'b0}};
    img_sel_valid  = 1'b0;
    img_sel        = {ENT_W{1'b0}};
    done_sel_valid = 1'b0;
    done_sel       = {ENT_W{1'b0}};
    for (i = NUM_OPS - 1; i >= 0; i = i - 1) begin
      if (data_cand[i] && ((data_cand & older_reg[i*NUM_OPS+:NUM_OPS]) == {NUM_OPS{1'b0}})) begin
        data_sel_valid = 1'b1;
        data_sel       = i[ENT_W-1:0];
      end
      if (img_cand[i] && ((img_cand & older_reg[i*NUM_OPS+:NUM_OPS]) == {NUM_OPS{1'b0}})) begin
        img_sel_valid = 1'b1;
        img_sel       = i[ENT_W-1:0];
      end
      if (done_cand[i]) begin
        done_sel_valid = 1'b1;
        done_sel       = i[ENT_W-1:0];
      end
    end

    free_slot_valid = 1'b0;
    free_slot       = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (free_slots_reg[i]) begin
        free_slot_valid = 1'b1;
        free_slot       = i[SLOT_W-1:0];
      end
    end
    free_img_valid = 1'b0;
    free_img       = {IMG_W{1'b0}};
    for (i = NUM_IMGS - 1; i >= 0; i = i - 1) begin
      if (free_imgs_reg[i]) begin
        free_img_valid = 1'b1;
        free_img       = i[IMG_W-1:0];
      end
    end

    slots_back = early_free ?
        {{(SCNT_W - CNT_W) {1'b0}}, resv_slots_reg[rd_free_ent*CNT_W+:CNT_W]} : {SCNT_W{1'b0}};
    imgs_back = {ICNT_W{1'b0}};
    for (i = 0; i < NUM_OPS; i = i + 1) begin
      if (release_set[i]) begin
        slots_back = slots_back + {{(SCNT_W - CNT_W) {1'b0}}, resv_slots_reg[i*CNT_W+:CNT_W]};
        imgs_back  = imgs_back + {{(ICNT_W - CNT_W) {1'b0}}, resv_imgs_reg[i*CNT_W+:CNT_W]};
      end
    end
  end

  // Port A request and response bookkeeping
  always @* begin
    pa_take = pa_valid_reg & pa_st_req_ready;
    pq_head_ent = pq_ent_reg[pq_head_reg*ENT_W+:ENT_W];
    pq_pop_live = pa_st_rsp_valid & ~pq_drop_reg[pq_head_reg] & ~killed[pq_head_ent];

    // A waiting request may be replaced only once taken; a killed one is dropped
    pa_load = img_sel_valid & free_img_valid & (~pa_valid_reg | pa_take | killed[pa_ent_reg]) &
        (pq_count_reg <= 3'd2);
    img_claim = pa_load;

    cur_idx = img_idx_reg[img_sel*CNT_W+:CNT_W];
    cur_left = img_left_reg[img_sel*CNT_W+:CNT_W];
    if (masked_reg[img_sel] && (cur_idx == {CNT_W{1'b0}})) begin
      img_src = vmask_reg[img_sel*`OJV_PREG_W+:`OJV_PREG_W];
    end else if (masked_reg[img_sel]) begin
      img_src = vs2_reg[img_sel*`OJV_PREG_W+:`OJV_PREG_W] +
          {{(`OJV_PREG_W - CNT_W) {1'b0}}, cur_idx} - 1'b1;
    end else begin
      img_src = vs2_reg[img_sel*`OJV_PREG_W+:`OJV_PREG_W] +
          {{(`OJV_PREG_W - CNT_W) {1'b0}}, cur_idx};
    end
  end

  // Bit ranges of the mask search, from the entry of the response
  always @* begin
    therm_start = {VLEN{1'b1}} << vstart_reg[pq_head_ent*`OJV_ELEM_W+:`OJV_ELEM_W];
    therm_evl   = ~({VLEN{1'b1}} << evl_reg[pq_head_ent*`OJV_ELEM_W+:`OJV_ELEM_W]);
    therm_split = {VLEN{1'b1}} << split_reg[pq_head_ent*`OJV_ELEM_W+:`OJV_ELEM_W];
  end

  // Next state
  always @* begin
    vd_next         = vd_reg;
    vmask_next      = vmask_reg;
    vs2_next        = vs2_reg;
    masked_next     = masked_reg;
    contig_next     = contig_reg;
    vstart_next     = vstart_reg;
    evl_next        = evl_reg;
    split_next      = split_reg;
    data_left_next  = data_left_reg;
    data_idx_next   = data_idx_reg;
    img_left_next   = img_left_reg;
    img_idx_next    = img_idx_reg;
    cap_wait_next   = cap_wait_reg;
    data_done_next  = data_done_reg;
    img_done_next   = img_done_reg;
    scan_done_next  = scan_done_reg;
    lo_valid_next   = lo_valid_reg;
    lo_next         = lo_reg;
    hi_valid_next   = hi_valid_reg;
    hi_next         = hi_reg;
    older_next      = older_reg;
    resv_slots_next = resv_slots_reg;
    resv_imgs_next  = resv_imgs_reg;
    own_slots_next  = own_slots_reg;
    own_imgs_next   = own_imgs_reg;
    slot_map_next   = slot_map_reg;
    img_map_next    = img_map_reg;
    free_slots_next = free_slots_reg;
    free_imgs_next  = free_imgs_reg;
    slot_cnt_next   = slot_cnt_reg + slots_back;
    img_cnt_next    = img_cnt_reg + imgs_back;
    pa_valid_next   = pa_valid_reg & ~pa_take & ~killed[pa_ent_reg];
    pa_vreg_next    = pa_vreg_reg;
    pa_ent_next     = pa_ent_reg;
    pa_img_next     = pa_img_reg;
    pa_last_next    = pa_last_reg;
    pa_mask_next    = pa_mask_reg;
    pq_ent_next     = pq_ent_reg;
    pq_img_next     = pq_img_reg;
    pq_last_next    = pq_last_reg;
    pq_mask_next    = pq_mask_reg;
    pq_drop_next    = pq_drop_reg;
    pq_head_next    = pq_head_reg;
    pq_tail_next    = pq_tail_reg;
    pq_count_next   = pq_count_reg;

    // Release: kill, or end of a perform pass
    for (i = 0; i < NUM_OPS; i = i + 1) begin
      if (release_set[i]) begin
        free_slots_next = free_slots_next | own_slots_reg[i*NUM_SLOTS+:NUM_SLOTS];
        free_imgs_next = free_imgs_next | own_imgs_reg[i*NUM_IMGS+:NUM_IMGS];
        own_slots_next[i*NUM_SLOTS+:NUM_SLOTS] = {NUM_SLOTS{1'b0}};
        own_imgs_next[i*NUM_IMGS+:NUM_IMGS] = {NUM_IMGS{1'b0}};
        resv_slots_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        resv_imgs_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        data_left_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        img_left_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        cap_wait_next[i] = 1'b0;
      end
    end
    if (early_free) begin
      free_slots_next[rd_free_slot] = 1'b1;
      own_slots_next[rd_free_ent*NUM_SLOTS+rd_free_slot] = 1'b0;
      resv_slots_next[rd_free_ent*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end

    // Port B: one data register per cycle
    data_claim = data_sel_valid & free_slot_valid;
    pb_valid_next = {
      pb_valid_reg[1] & ~killed[pb_ent_reg[ENT_W+:ENT_W]],
      pb_valid_reg[0] & ~killed[pb_ent_reg[0+:ENT_W]],
      data_claim
    };
    pb_slot_next = {pb_slot_reg[0+:2*SLOT_W], free_slot};
    pb_ent_next = {pb_ent_reg[0+:2*ENT_W], data_sel};
    pb_last_next = {pb_last_reg[1:0], data_left_reg[data_sel*CNT_W+:CNT_W] == ONE};
    pb_vreg_next = vd_reg[data_sel*`OJV_PREG_W+:`OJV_PREG_W] +
        {{(`OJV_PREG_W - CNT_W) {1'b0}}, data_idx_reg[data_sel*CNT_W+:CNT_W]};
    if (data_claim) begin
      free_slots_next[free_slot] = 1'b0;
      own_slots_next[data_sel*NUM_SLOTS+free_slot] = 1'b1;
      slot_map_next[(data_sel*MAX_REGS+{29'd0, data_idx_reg[data_sel*CNT_W+:3]})*SLOT_W+:SLOT_W] =
          free_slot;
      data_left_next[data_sel*CNT_W+:CNT_W] = data_left_reg[data_sel*CNT_W+:CNT_W] - ONE;
      data_idx_next[data_sel*CNT_W+:CNT_W] = data_idx_reg[data_sel*CNT_W+:CNT_W] + ONE;
    end
    if (pb_valid_reg[2] && pb_last_reg[2] && !killed[pb_ent_reg[2*ENT_W+:ENT_W]]) begin
      data_done_next[pb_ent_reg[2*ENT_W+:ENT_W]] = 1'b1;
    end

    // Port A: claim an image when the request is loaded
    if (img_claim) begin
      pa_valid_next = 1'b1;
      pa_vreg_next = img_src;
      pa_ent_next = img_sel;
      pa_img_next = free_img;
      pa_last_next = (cur_left == ONE);
      pa_mask_next = masked_reg[img_sel] & (cur_idx == {CNT_W{1'b0}});
      free_imgs_next[free_img] = 1'b0;
      own_imgs_next[img_sel*NUM_IMGS+free_img] = 1'b1;
      img_map_next[(img_sel*MAX_IMGS+{28'd0, cur_idx})*IMG_W+:IMG_W] = free_img;
      img_left_next[img_sel*CNT_W+:CNT_W] = cur_left - ONE;
      img_idx_next[img_sel*CNT_W+:CNT_W] = cur_idx + ONE;
    end

    // Responses still due are dropped when their store is killed
    for (i = 0; i < PQ_DEPTH; i = i + 1) begin
      if (killed[pq_ent_reg[i*ENT_W+:ENT_W]]) begin
        pq_drop_next[i] = 1'b1;
      end
    end
    if (pa_take) begin
      pq_ent_next[pq_tail_reg*ENT_W+:ENT_W] = pa_ent_reg;
      pq_img_next[pq_tail_reg*IMG_W+:IMG_W] = pa_img_reg;
      pq_last_next[pq_tail_reg] = pa_last_reg;
      pq_mask_next[pq_tail_reg] = pa_mask_reg;
      pq_drop_next[pq_tail_reg] = killed[pa_ent_reg];
      pq_tail_next = pq_tail_reg + 1'b1;
    end
    if (pa_st_rsp_valid) begin
      pq_head_next = pq_head_reg + 1'b1;
    end
    if (pa_take && !pa_st_rsp_valid) begin
      pq_count_next = pq_count_reg + 1'b1;
    end else if (!pa_take && pa_st_rsp_valid) begin
      pq_count_next = pq_count_reg - 1'b1;
    end
    if (pq_pop_live && pq_last_reg[pq_head_reg]) begin
      img_done_next[pq_head_ent] = 1'b1;
    end

    // Mask search
    sa_valid_next = pq_pop_live & pq_mask_reg[pq_head_reg];
    sa_ent_next = pq_head_ent;
    sa_lo_vec_next = s_vrfa_data & therm_start & therm_evl;
    sa_hi_vec_next = s_vrfa_data & therm_start & therm_evl & therm_split;
    sb_valid_next = sa_valid_reg & ~killed[sa_ent_reg];
    sb_ent_next = sa_ent_reg;
    {sb_lo_valid_next, sb_lo_next} = first_set(sa_lo_vec_reg);
    {sb_hi_valid_next, sb_hi_next} = first_set(sa_hi_vec_reg);
    if (sb_valid_reg && !killed[sb_ent_reg]) begin
      scan_done_next[sb_ent_reg] = 1'b1;
      lo_valid_next[sb_ent_reg] = sb_lo_valid_reg;
      lo_next[sb_ent_reg*`OJV_ELEM_W+:`OJV_ELEM_W] = {{(`OJV_ELEM_W - BIT_W) {1'b0}}, sb_lo_reg};
      hi_valid_next[sb_ent_reg] = sb_hi_valid_reg;
      hi_next[sb_ent_reg*`OJV_ELEM_W+:`OJV_ELEM_W] = {{(`OJV_ELEM_W - BIT_W) {1'b0}}, sb_hi_reg};
    end

    // Capture done, one store per cycle
    cd_valid_next = done_sel_valid;
    cd_ent_next = done_sel;
    cd_lo_valid_next = lo_valid_reg[done_sel];
    cd_lo_next = lo_reg[done_sel*`OJV_ELEM_W+:`OJV_ELEM_W];
    cd_hi_valid_next = hi_valid_reg[done_sel];
    cd_hi_next = hi_reg[done_sel*`OJV_ELEM_W+:`OJV_ELEM_W];
    if (done_sel_valid) begin
      cap_wait_next[done_sel] = 1'b0;
    end

    // Reservation
    slot_cnt_next = slot_cnt_next - (alloc_live ? {{(SCNT_W - CNT_W) {1'b0}}, alloc_nregs} :
        {SCNT_W{1'b0}});
    img_cnt_next = img_cnt_next - (alloc_live ? {{(ICNT_W - CNT_W) {1'b0}}, alloc_nimg} :
        {ICNT_W{1'b0}});
    if (alloc_live) begin
      vd_next[alloc_ent*`OJV_PREG_W+:`OJV_PREG_W] = st_alloc_rec[`OJV_OP_VD];
      vmask_next[alloc_ent*`OJV_PREG_W+:`OJV_PREG_W] = st_alloc_rec[`OJV_OP_VMASK];
      vs2_next[alloc_ent*`OJV_PREG_W+:`OJV_PREG_W] = st_alloc_rec[`OJV_OP_VS2];
      masked_next[alloc_ent] = alloc_masked;
      contig_next[alloc_ent] = (st_alloc_rec[`OJV_OP_MOP] == `OJV_MOP_UNIT) &&
          (st_alloc_rec[`OJV_OP_NF] == 3'd0);
      vstart_next[alloc_ent*`OJV_ELEM_W+:`OJV_ELEM_W] = st_alloc_rec[`OJV_OP_VSTART];
      evl_next[alloc_ent*`OJV_ELEM_W+:`OJV_ELEM_W] = st_alloc_rec[`OJV_OP_EVL];
      split_next[alloc_ent*`OJV_ELEM_W+:`OJV_ELEM_W] = st_alloc_split;
      data_left_next[alloc_ent*CNT_W+:CNT_W] = alloc_nregs;
      data_idx_next[alloc_ent*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      img_left_next[alloc_ent*CNT_W+:CNT_W] = alloc_nimg;
      img_idx_next[alloc_ent*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      resv_slots_next[alloc_ent*CNT_W+:CNT_W] = alloc_nregs;
      resv_imgs_next[alloc_ent*CNT_W+:CNT_W] = alloc_nimg;
      cap_wait_next[alloc_ent] = 1'b1;
      data_done_next[alloc_ent] = 1'b0;
      img_done_next[alloc_ent] = (alloc_nimg == {CNT_W{1'b0}});
      scan_done_next[alloc_ent] = ~alloc_masked;
      lo_valid_next[alloc_ent] = 1'b0;
      hi_valid_next[alloc_ent] = 1'b0;
      for (j = 0; j < NUM_OPS; j = j + 1) begin
        older_next[alloc_ent*NUM_OPS+j] = cap_wait_reg[j] & ~release_set[j];
        older_next[j*NUM_OPS+{29'd0, alloc_ent}] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_left_reg  <= {(NUM_OPS * CNT_W) {1'b0}};
      data_idx_reg   <= {(NUM_OPS * CNT_W) {1'b0}};
      img_left_reg   <= {(NUM_OPS * CNT_W) {1'b0}};
      img_idx_reg    <= {(NUM_OPS * CNT_W) {1'b0}};
      cap_wait_reg   <= {NUM_OPS{1'b0}};
      data_done_reg  <= {NUM_OPS{1'b0}};
      img_done_reg   <= {NUM_OPS{1'b0}};
      scan_done_reg  <= {NUM_OPS{1'b0}};
      lo_valid_reg   <= {NUM_OPS{1'b0}};
      hi_valid_reg   <= {NUM_OPS{1'b0}};
      older_reg      <= {(NUM_OPS * NUM_OPS) {1'b0}};
      resv_slots_reg <= {(NUM_OPS * CNT_W) {1'b0}};
      resv_imgs_reg  <= {(NUM_OPS * CNT_W) {1'b0}};
      own_slots_reg  <= {(NUM_OPS * NUM_SLOTS) {1'b0}};
      own_imgs_reg   <= {(NUM_OPS * NUM_IMGS) {1'b0}};
      free_slots_reg <= {NUM_SLOTS{1'b1}};
      free_imgs_reg  <= {NUM_IMGS{1'b1}};
      slot_cnt_reg   <= NUM_SLOTS[SCNT_W-1:0];
      img_cnt_reg    <= NUM_IMGS[ICNT_W-1:0];
      pb_valid_reg   <= 3'b000;
      pa_valid_reg   <= 1'b0;
      pq_drop_reg    <= {PQ_DEPTH{1'b0}};
      pq_head_reg    <= {PQ_W{1'b0}};
      pq_tail_reg    <= {PQ_W{1'b0}};
      pq_count_reg   <= {(PQ_W + 1) {1'b0}};
      sa_valid_reg   <= 1'b0;
      sb_valid_reg   <= 1'b0;
      cd_valid_reg   <= 1'b0;
    end else begin
      data_left_reg  <= data_left_next;
      data_idx_reg   <= data_idx_next;
      img_left_reg   <= img_left_next;
      img_idx_reg    <= img_idx_next;
      cap_wait_reg   <= cap_wait_next;
      data_done_reg  <= data_done_next;
      img_done_reg   <= img_done_next;
      scan_done_reg  <= scan_done_next;
      lo_valid_reg   <= lo_valid_next;
      hi_valid_reg   <= hi_valid_next;
      older_reg      <= older_next;
      resv_slots_reg <= resv_slots_next;
      resv_imgs_reg  <= resv_imgs_next;
      own_slots_reg  <= own_slots_next;
      own_imgs_reg   <= own_imgs_next;
      free_slots_reg <= free_slots_next;
      free_imgs_reg  <= free_imgs_next;
      slot_cnt_reg   <= slot_cnt_next;
      img_cnt_reg    <= img_cnt_next;
      pb_valid_reg   <= pb_valid_next;
      pa_valid_reg   <= pa_valid_next;
      pq_drop_reg    <= pq_drop_next;
      pq_head_reg    <= pq_head_next;
      pq_tail_reg    <= pq_tail_next;
      pq_count_reg   <= pq_count_next;
      sa_valid_reg   <= sa_valid_next;
      sb_valid_reg   <= sb_valid_next;
      cd_valid_reg   <= cd_valid_next;
    end
  end

  // Payload registers, not reset
  always @(posedge clk) begin
    vd_reg          <= vd_next;
    vmask_reg       <= vmask_next;
    vs2_reg         <= vs2_next;
    masked_reg      <= masked_next;
    contig_reg      <= contig_next;
    vstart_reg      <= vstart_next;
    evl_reg         <= evl_next;
    split_reg       <= split_next;
    lo_reg          <= lo_next;
    hi_reg          <= hi_next;
    slot_map_reg    <= slot_map_next;
    img_map_reg     <= img_map_next;
    pb_slot_reg     <= pb_slot_next;
    pb_ent_reg      <= pb_ent_next;
    pb_last_reg     <= pb_last_next;
    pb_vreg_reg     <= pb_vreg_next;
    pa_vreg_reg     <= pa_vreg_next;
    pa_ent_reg      <= pa_ent_next;
    pa_img_reg      <= pa_img_next;
    pa_last_reg     <= pa_last_next;
    pa_mask_reg     <= pa_mask_next;
    pq_ent_reg      <= pq_ent_next;
    pq_img_reg      <= pq_img_next;
    pq_last_reg     <= pq_last_next;
    pq_mask_reg     <= pq_mask_next;
    sa_ent_reg      <= sa_ent_next;
    sa_lo_vec_reg   <= sa_lo_vec_next;
    sa_hi_vec_reg   <= sa_hi_vec_next;
    sb_ent_reg      <= sb_ent_next;
    sb_lo_valid_reg <= sb_lo_valid_next;
    sb_lo_reg       <= sb_lo_next;
    sb_hi_valid_reg <= sb_hi_valid_next;
    sb_hi_reg       <= sb_hi_next;
    cd_ent_reg      <= cd_ent_next;
    cd_lo_valid_reg <= cd_lo_valid_next;
    cd_lo_reg       <= cd_lo_next;
    cd_hi_valid_reg <= cd_hi_valid_next;
    cd_hi_reg       <= cd_hi_next;
  end

  assign st_free_slots = slot_cnt_reg;
  assign st_free_imgs = img_cnt_reg;

  // A store killed in the cycle its capture-done leaves is not reported
  assign cap_done_valid = cd_valid_reg & ~killed[cd_ent_reg];
  assign cap_done_ent = cd_ent_reg;
  assign cap_lo_valid = cd_lo_valid_reg;
  assign cap_lo = cd_lo_reg;
  assign cap_hi_valid = cd_hi_valid_reg;
  assign cap_hi = cd_hi_reg;

  assign m_vrfb_valid = rst_n & pb_valid_reg[0];
  assign m_vrfb_reg = pb_vreg_reg;
  assign pa_st_req_valid = pa_valid_reg;
  assign pa_st_req_reg = pa_vreg_reg;

  assign slot_wr_en = pb_valid_reg[2] & ~killed[pb_ent_reg[2*ENT_W+:ENT_W]];
  assign slot_wr_addr = pb_slot_reg[2*SLOT_W+:SLOT_W];
  assign img_wr_en = pq_pop_live;
  assign img_wr_addr = pq_img_reg[pq_head_reg*IMG_W+:IMG_W];

  // The image RAM is read in the request cycle, so its decode has a stage of its own
  assign img_ram_rd_en = img_rd_valid;
  assign img_ram_rd_addr = img_map_reg[(img_rd_ent*MAX_IMGS+{28'd0, img_rd_idx})*IMG_W+:IMG_W];

  assign lk_row = slot_map_reg[lk_ent*MAX_REGS*SLOT_W+:MAX_REGS*SLOT_W];

  assign cap_idle = (pb_valid_reg == 3'b000) & ~pa_valid_reg & (pq_count_reg == {(PQ_W + 1) {1'b0}}) &
      ~sa_valid_reg & ~sb_valid_reg & ~cd_valid_reg;

endmodule
