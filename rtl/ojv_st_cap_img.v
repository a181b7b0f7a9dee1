// Operand-image capture of the store buffer
//
// We count the operand images a store reserves and pick each image from the
// free bitmap when its port-A request is loaded, mask first, then the index
// registers. A request waits until the AGU's arbiter takes it, and a small
// queue matches the responses, which come two cycles later. The mask also feeds
// a two-stage search for the first active element below and above the split.
`include "ojv_defs.vh"

module ojv_st_cap_img #(
    parameter VLEN     = 512,
    parameter NUM_OPS  = 8,
    parameter NUM_IMGS = 16
) (
    input wire clk,
    input wire rst_n,

    // Kills and releases of this cycle, and the capture order
    input wire [        NUM_OPS-1:0] killed,
    input wire [        NUM_OPS-1:0] release_set,
    input wire [NUM_OPS*NUM_OPS-1:0] older,

    input wire                       alloc_live,
    input wire [$clog2(NUM_OPS)-1:0] alloc_ent,
    // The record also carries fields that other units use
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `OJV_OP_W-1:0] alloc_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `OJV_ELEM_W-1:0] alloc_split,

    output wire [     $clog2(NUM_IMGS):0] free_count,
    output wire [            NUM_OPS-1:0] img_done,
    output wire [            NUM_OPS-1:0] scan_done,
    output wire [            NUM_OPS-1:0] lo_valid,
    output wire [NUM_OPS*`OJV_ELEM_W-1:0] lo,
    output wire [            NUM_OPS-1:0] hi_valid,
    output wire [NUM_OPS*`OJV_ELEM_W-1:0] hi,

    output wire                   pa_st_req_valid,
    input  wire                   pa_st_req_ready,
    output wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    input  wire                   pa_st_rsp_valid,
    input  wire [       VLEN-1:0] s_vrfa_data,

    output wire                        img_wr_en,
    output wire [$clog2(NUM_IMGS)-1:0] img_wr_addr,

    input  wire                        img_rd_valid,
    input  wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    input  wire [                 3:0] img_rd_idx,
    output wire                        img_ram_rd_en,
    output wire [$clog2(NUM_IMGS)-1:0] img_ram_rd_addr,

    output wire idle
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam IMG_W = $clog2(NUM_IMGS);
  localparam ICNT_W = IMG_W + 1;
  localparam MAX_IMGS = 9;
  localparam CNT_W = 4;
  localparam BIT_W = $clog2(VLEN);
  localparam PQ_DEPTH = 4;
  localparam PQ_W = 2;
  localparam [CNT_W-1:0] ONE = 4'd1;

  // Per-entry operands of the store
  reg     [   NUM_OPS*`OJV_PREG_W-1:0] vmask_reg;
  reg     [   NUM_OPS*`OJV_PREG_W-1:0] vmask_next;
  reg     [   NUM_OPS*`OJV_PREG_W-1:0] vs2_reg;
  reg     [   NUM_OPS*`OJV_PREG_W-1:0] vs2_next;
  reg     [               NUM_OPS-1:0] masked_reg;
  reg     [               NUM_OPS-1:0] masked_next;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] vstart_reg;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] vstart_next;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] evl_reg;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] evl_next;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] split_reg;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] split_next;

  // ord sends the split a cycle after the reservation
  reg                                  split_wr_reg;
  reg     [                 ENT_W-1:0] split_ent_reg;

  // Per-entry capture progress and search results
  reg     [         NUM_OPS*CNT_W-1:0] img_left_reg;
  reg     [         NUM_OPS*CNT_W-1:0] img_left_next;
  reg     [         NUM_OPS*CNT_W-1:0] img_idx_reg;
  reg     [         NUM_OPS*CNT_W-1:0] img_idx_next;
  reg     [               NUM_OPS-1:0] img_done_reg;
  reg     [               NUM_OPS-1:0] img_done_next;
  reg     [               NUM_OPS-1:0] scan_done_reg;
  reg     [               NUM_OPS-1:0] scan_done_next;
  reg     [               NUM_OPS-1:0] lo_valid_reg;
  reg     [               NUM_OPS-1:0] lo_valid_next;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] lo_reg;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] lo_next;
  reg     [               NUM_OPS-1:0] hi_valid_reg;
  reg     [               NUM_OPS-1:0] hi_valid_next;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] hi_reg;
  reg     [   NUM_OPS*`OJV_ELEM_W-1:0] hi_next;

  // Reservations, ownership and map
  reg     [         NUM_OPS*CNT_W-1:0] resv_imgs_reg;
  reg     [         NUM_OPS*CNT_W-1:0] resv_imgs_next;
  reg     [      NUM_OPS*NUM_IMGS-1:0] own_imgs_reg;
  reg     [      NUM_OPS*NUM_IMGS-1:0] own_imgs_next;
  reg     [NUM_OPS*MAX_IMGS*IMG_W-1:0] img_map_reg;
  reg     [NUM_OPS*MAX_IMGS*IMG_W-1:0] img_map_next;

  // Free bitmap and unreserved count
  reg     [              NUM_IMGS-1:0] free_imgs_reg;
  reg     [              NUM_IMGS-1:0] free_imgs_next;
  reg     [                ICNT_W-1:0] img_cnt_reg;
  reg     [                ICNT_W-1:0] img_cnt_next;

  // Port A request held until the arbiter takes it
  reg                                  pa_valid_reg;
  reg                                  pa_valid_next;
  reg     [           `OJV_PREG_W-1:0] pa_vreg_reg;
  reg     [           `OJV_PREG_W-1:0] pa_vreg_next;
  reg     [                 ENT_W-1:0] pa_ent_reg;
  reg     [                 ENT_W-1:0] pa_ent_next;
  reg     [                 IMG_W-1:0] pa_img_reg;
  reg     [                 IMG_W-1:0] pa_img_next;
  reg                                  pa_last_reg;
  reg                                  pa_last_next;
  reg                                  pa_mask_reg;
  reg                                  pa_mask_next;

  // Port A responses still due, in request order
  reg     [        PQ_DEPTH*ENT_W-1:0] pq_ent_reg;
  reg     [        PQ_DEPTH*ENT_W-1:0] pq_ent_next;
  reg     [        PQ_DEPTH*IMG_W-1:0] pq_img_reg;
  reg     [        PQ_DEPTH*IMG_W-1:0] pq_img_next;
  reg     [              PQ_DEPTH-1:0] pq_last_reg;
  reg     [              PQ_DEPTH-1:0] pq_last_next;
  reg     [              PQ_DEPTH-1:0] pq_mask_reg;
  reg     [              PQ_DEPTH-1:0] pq_mask_next;
  reg     [              PQ_DEPTH-1:0] pq_drop_reg;
  reg     [              PQ_DEPTH-1:0] pq_drop_next;
  reg     [                  PQ_W-1:0] pq_head_reg;
  reg     [                  PQ_W-1:0] pq_head_next;
  reg     [                  PQ_W-1:0] pq_tail_reg;
  reg     [                  PQ_W-1:0] pq_tail_next;
  reg     [                    PQ_W:0] pq_count_reg;
  reg     [                    PQ_W:0] pq_count_next;

  // Mask search: active vectors, then first set bits
  reg                                  sa_valid_reg;
  reg                                  sa_valid_next;
  reg     [                 ENT_W-1:0] sa_ent_reg;
  reg     [                 ENT_W-1:0] sa_ent_next;
  reg     [                  VLEN-1:0] sa_lo_vec_reg;
  reg     [                  VLEN-1:0] sa_lo_vec_next;
  reg     [                  VLEN-1:0] sa_hi_vec_reg;
  reg     [                  VLEN-1:0] sa_hi_vec_next;
  reg                                  sb_valid_reg;
  reg                                  sb_valid_next;
  reg     [                 ENT_W-1:0] sb_ent_reg;
  reg     [                 ENT_W-1:0] sb_ent_next;
  reg                                  sb_lo_valid_reg;
  reg                                  sb_lo_valid_next;
  reg     [                 BIT_W-1:0] sb_lo_reg;
  reg     [                 BIT_W-1:0] sb_lo_next;
  reg                                  sb_hi_valid_reg;
  reg                                  sb_hi_valid_next;
  reg     [                 BIT_W-1:0] sb_hi_reg;
  reg     [                 BIT_W-1:0] sb_hi_next;

  // Combinational helpers
  reg     [               NUM_OPS-1:0] img_cand;
  reg                                  img_sel_valid;
  reg     [                 ENT_W-1:0] img_sel;
  reg                                  free_img_valid;
  reg     [                 IMG_W-1:0] free_img;
  reg     [                ICNT_W-1:0] imgs_back;
  reg                                  img_claim;
  reg                                  pa_take;
  reg                                  pa_load;
  reg                                  pq_pop_live;
  reg     [                 ENT_W-1:0] pq_head_ent;
  reg     [                  VLEN-1:0] therm_start;
  reg     [                  VLEN-1:0] therm_evl;
  reg     [                  VLEN-1:0] therm_split;
  reg     [           `OJV_PREG_W-1:0] img_src;
  reg     [                 CNT_W-1:0] cur_idx;
  reg     [                 CNT_W-1:0] cur_left;
  reg     [                 CNT_W-1:0] alloc_nimg;
  reg                                  alloc_masked;
  integer                              i;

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

  // Oldest candidate and free pick
  always @* begin
    alloc_nimg   = alloc_rec[`OJV_OP_NIMG];
    alloc_masked = ~alloc_rec[`OJV_OP_VM];

    for (i = 0; i < NUM_OPS; i = i + 1) begin
      img_cand[i] = (img_left_reg[i*CNT_W+:CNT_W] != {CNT_W{1'b0}}) & ~killed[i];
    end

    img_sel_valid = 1'b0;
    img_sel       = {ENT_W{1'b0}};
    for (i = NUM_OPS - 1; i >= 0; i = i - 1) begin
      if (img_cand[i] && ((img_cand & older[i*NUM_OPS+:NUM_OPS]) == {NUM_OPS{1'b0}})) begin
        img_sel_valid = 1'b1;
        img_sel       = i[ENT_W-1:0];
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

    imgs_back = {ICNT_W{1'b0}};
    for (i = 0; i < NUM_OPS; i = i + 1) begin
      if (release_set[i]) begin
        imgs_back = imgs_back + {{(ICNT_W - CNT_W) {1'b0}}, resv_imgs_reg[i*CNT_W+:CNT_W]};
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
    vmask_next     = vmask_reg;
    vs2_next       = vs2_reg;
    masked_next    = masked_reg;
    vstart_next    = vstart_reg;
    evl_next       = evl_reg;
    split_next     = split_reg;
    img_left_next  = img_left_reg;
    img_idx_next   = img_idx_reg;
    img_done_next  = img_done_reg;
    scan_done_next = scan_done_reg;
    lo_valid_next  = lo_valid_reg;
    lo_next        = lo_reg;
    hi_valid_next  = hi_valid_reg;
    hi_next        = hi_reg;
    resv_imgs_next = resv_imgs_reg;
    own_imgs_next  = own_imgs_reg;
    img_map_next   = img_map_reg;
    free_imgs_next = free_imgs_reg;
    img_cnt_next   = img_cnt_reg + imgs_back;
    pa_valid_next  = pa_valid_reg & ~pa_take & ~killed[pa_ent_reg];
    pa_vreg_next   = pa_vreg_reg;
    pa_ent_next    = pa_ent_reg;
    pa_img_next    = pa_img_reg;
    pa_last_next   = pa_last_reg;
    pa_mask_next   = pa_mask_reg;
    pq_ent_next    = pq_ent_reg;
    pq_img_next    = pq_img_reg;
    pq_last_next   = pq_last_reg;
    pq_mask_next   = pq_mask_reg;
    pq_drop_next   = pq_drop_reg;
    pq_head_next   = pq_head_reg;
    pq_tail_next   = pq_tail_reg;
    pq_count_next  = pq_count_reg;

    // Release: kill, or end of a perform pass
    for (i = 0; i < NUM_OPS; i = i + 1) begin
      if (release_set[i]) begin
        free_imgs_next = free_imgs_next | own_imgs_reg[i*NUM_IMGS+:NUM_IMGS];
        own_imgs_next[i*NUM_IMGS+:NUM_IMGS] = {NUM_IMGS{1'b0}};
        resv_imgs_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        img_left_next[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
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

    // Reservation
    if (split_wr_reg) begin
      split_next[split_ent_reg*`OJV_ELEM_W+:`OJV_ELEM_W] = alloc_split;
    end
    img_cnt_next = img_cnt_next - (alloc_live ? {{(ICNT_W - CNT_W) {1'b0}}, alloc_nimg} :
        {ICNT_W{1'b0}});
    if (alloc_live) begin
      vmask_next[alloc_ent*`OJV_PREG_W+:`OJV_PREG_W] = alloc_rec[`OJV_OP_VMASK];
      vs2_next[alloc_ent*`OJV_PREG_W+:`OJV_PREG_W] = alloc_rec[`OJV_OP_VS2];
      masked_next[alloc_ent] = alloc_masked;
      vstart_next[alloc_ent*`OJV_ELEM_W+:`OJV_ELEM_W] = alloc_rec[`OJV_OP_VSTART];
      evl_next[alloc_ent*`OJV_ELEM_W+:`OJV_ELEM_W] = alloc_rec[`OJV_OP_EVL];
      img_left_next[alloc_ent*CNT_W+:CNT_W] = alloc_nimg;
      img_idx_next[alloc_ent*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      resv_imgs_next[alloc_ent*CNT_W+:CNT_W] = alloc_nimg;
      img_done_next[alloc_ent] = (alloc_nimg == {CNT_W{1'b0}});
      scan_done_next[alloc_ent] = ~alloc_masked;
      lo_valid_next[alloc_ent] = 1'b0;
      hi_valid_next[alloc_ent] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      img_left_reg  <= {(NUM_OPS * CNT_W) {1'b0}};
      img_idx_reg   <= {(NUM_OPS * CNT_W) {1'b0}};
      img_done_reg  <= {NUM_OPS{1'b0}};
      scan_done_reg <= {NUM_OPS{1'b0}};
      lo_valid_reg  <= {NUM_OPS{1'b0}};
      hi_valid_reg  <= {NUM_OPS{1'b0}};
      resv_imgs_reg <= {(NUM_OPS * CNT_W) {1'b0}};
      own_imgs_reg  <= {(NUM_OPS * NUM_IMGS) {1'b0}};
      free_imgs_reg <= {NUM_IMGS{1'b1}};
      img_cnt_reg   <= NUM_IMGS[ICNT_W-1:0];
      pa_valid_reg  <= 1'b0;
      pq_drop_reg   <= {PQ_DEPTH{1'b0}};
      pq_head_reg   <= {PQ_W{1'b0}};
      pq_tail_reg   <= {PQ_W{1'b0}};
      pq_count_reg  <= {(PQ_W + 1) {1'b0}};
      sa_valid_reg  <= 1'b0;
      sb_valid_reg  <= 1'b0;
      split_wr_reg  <= 1'b0;
    end else begin
      img_left_reg  <= img_left_next;
      img_idx_reg   <= img_idx_next;
      img_done_reg  <= img_done_next;
      scan_done_reg <= scan_done_next;
      lo_valid_reg  <= lo_valid_next;
      hi_valid_reg  <= hi_valid_next;
      resv_imgs_reg <= resv_imgs_next;
      own_imgs_reg  <= own_imgs_next;
      free_imgs_reg <= free_imgs_next;
      img_cnt_reg   <= img_cnt_next;
      pa_valid_reg  <= pa_valid_next;
      pq_drop_reg   <= pq_drop_next;
      pq_head_reg   <= pq_head_next;
      pq_tail_reg   <= pq_tail_next;
      pq_count_reg  <= pq_count_next;
      sa_valid_reg  <= sa_valid_next;
      sb_valid_reg  <= sb_valid_next;
      split_wr_reg  <= alloc_live;
    end
  end

  // Payload registers, not reset
  always @(posedge clk) begin
    vmask_reg       <= vmask_next;
    vs2_reg         <= vs2_next;
    masked_reg      <= masked_next;
    vstart_reg      <= vstart_next;
    evl_reg         <= evl_next;
    split_reg       <= split_next;
    split_ent_reg   <= alloc_ent;
    lo_reg          <= lo_next;
    hi_reg          <= hi_next;
    img_map_reg     <= img_map_next;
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
  end

  assign free_count = img_cnt_reg;
  assign img_done = img_done_reg;
  assign scan_done = scan_done_reg;
  assign lo_valid = lo_valid_reg;
  assign lo = lo_reg;
  assign hi_valid = hi_valid_reg;
  assign hi = hi_reg;

  assign pa_st_req_valid = pa_valid_reg;
  assign pa_st_req_reg = pa_vreg_reg;

  assign img_wr_en = pq_pop_live;
  assign img_wr_addr = pq_img_reg[pq_head_reg*IMG_W+:IMG_W];

  // The image RAM is read in the request cycle, so its decode has a stage of its own
  assign img_ram_rd_en = img_rd_valid;
  assign img_ram_rd_addr = img_map_reg[(img_rd_ent*MAX_IMGS+{28'd0, img_rd_idx})*IMG_W+:IMG_W];

  assign idle = ~pa_valid_reg & (pq_count_reg == {(PQ_W + 1) {1'b0}}) & ~sa_valid_reg &
      ~sb_valid_reg;

endmodule
