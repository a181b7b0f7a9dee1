// Bound checker of ojv_agu

`include "ojv_defs.vh"
module ojv_agu_chk #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                       nxt_valid,
    input wire                       nxt_take,
    input wire [$clog2(NUM_OPS)-1:0] nxt_ent,
    input wire [                1:0] nxt_pass,
    input wire [      `OJV_OP_W-1:0] nxt_rec,
    input wire                       pass_done_valid,
    input wire [$clog2(NUM_OPS)-1:0] pass_done_ent,

    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire                     abort_valid,
    input wire [   `OJV_TAG_W-1:0] abort_tag,

    input wire                   m_vrfa_valid,
    input wire [`OJV_PREG_W-1:0] m_vrfa_reg,
    input wire                   pa_st_req_valid,
    input wire                   pa_st_req_ready,
    input wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    input wire                   pa_st_rsp_valid,

    input wire                        img_rd_valid,
    input wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    input wire                        c_img_rd_valid,
    input wire                        e_img_rd_valid,
    input wire [                 3:0] img_rd_idx,
    input wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,

    input wire                       poison_valid,
    input wire [$clog2(NUM_OPS)-1:0] poison_ent,
    input wire [    `OJV_ELEM_W-1:0] poison_elem,
    input wire                       agu_err_valid,
    input wire                       c_img_err_valid,
    input wire                       e_img_err_valid,
    input wire [        NUM_OPS-1:0] check_ent_reg,

    input wire                       lq_valid,
    input wire                       lq_ready,
    input wire [                1:0] lq_kind,
    input wire                       lq_last,
    input wire [$clog2(NUM_OPS)-1:0] lq_ent,
    input wire [     `OJV_TAG_W-1:0] lq_tag,
    input wire                       lq_fof,
    input wire [      `OJV_VA_W-1:0] lq_va,
    input wire                       lq_pre,
    input wire [     `OJV_PPN_W-1:0] lq_ppn,
    input wire [                1:0] lq_status,
    input wire [         VLEN/8-1:0] lq_bmask,
    input wire [    `OJV_ELEM_W-1:0] lq_elem,
    input wire [    `OJV_PREG_W-1:0] lq_reg,
    input wire [                3:0] lq_rel,
    input wire [ $clog2(VLEN/8)-1:0] lq_rot,

    input wire                   fl_valid,
    input wire                   fl_ready,
    input wire [ `OJV_TAG_W-1:0] fl_tag,
    input wire [`OJV_PREG_W-1:0] fl_reg,
    input wire [     VLEN/8-1:0] fl_bmask,
    input wire                   fl_restore,
    input wire [       VLEN-1:0] fl_data,

    input wire                  lq_list,
    input wire                  lq_ord,
    input wire                  ri_valid,
    input wire                  rs_req_valid,
    input wire                  rs_req_ready,
    input wire [`OJV_TAG_W-1:0] rs_req_tag,

    // Internal
    input wire       porta_contend,
    input wire [2:0] setup_count,
    input wire       setup_overrun,
    input wire       walk_busy,
    input wire       mask_req_grant,
    input wire       list_req_grant,
    input wire       c_nxt_take,
    input wire       e_pass_take,
    input wire       c_lq_valid,
    input wire       k_lq_valid,
    input wire       c_fl_valid,
    input wire       lf_fl_valid,
    input wire       r_fl_valid,
    input wire       contig_busy,
    input wire       list_busy,
    input wire       rest_busy,

    // Element engine setup entries and their read landings
    input wire [2:0] setup_valid,
    input wire [8:0] setup_id,
    input wire [2:0] setup_mask_req,
    input wire [2:0] setup_mask_have,
    input wire [2:0] setup_idx_req,
    input wire [2:0] setup_idx_have,
    input wire       land_valid,
    input wire [1:0] land_owner,
    input wire [2:0] land_id,
    input wire       walker_holds,
    input wire [2:0] walker_id,

    // Piece stream
    input wire                                    ps_valid,
    input wire                                    ps_ready,
    input wire [             $clog2(NUM_OPS)-1:0] ps_ent,
    input wire [                  `OJV_TAG_W-1:0] ps_tag,
    input wire [                             1:0] ps_kind,
    input wire                                    ps_last,
    input wire [                             3:0] ps_pvalid,
    input wire [4*(`OJV_VA_W-$clog2(VLEN/8))-1:0] ps_line,
    input wire [                 4*`OJV_PC_W-1:0] ps_piece
);

  localparam ENT_W = $clog2(NUM_OPS);

  wire lq_store = (lq_kind == `OJV_ITEM_STORE) || (lq_kind == `OJV_ITEM_STORE_END);
  wire lq_line = (lq_kind == `OJV_ITEM_LOAD) || (lq_kind == `OJV_ITEM_STORE);
  wire lq_killed = kill_valid && (lq_store ? kill_ent[lq_ent] : kill_mask[lq_tag]);
  wire lq_fire = lq_valid && lq_ready;
  wire fl_killed = kill_valid && kill_mask[fl_tag];
  wire ps_store = ps_kind == `OJV_ITEM_STORE;
  wire ps_killed = kill_valid && (ps_store ? kill_ent[ps_ent] : kill_mask[ps_tag]);
  wire nxt_store = nxt_rec[`OJV_OP_STORE];

  // Line stream handshake
  a_lq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && !lq_ready && !lq_killed |=> lq_valid &&
      $stable(
      {lq_kind, lq_last, lq_ent, lq_tag, lq_fof, lq_va, lq_pre, lq_ppn, lq_status, lq_bmask,
               lq_elem, lq_reg, lq_rel, lq_rot}
  ));

  // Fill handshake
  a_fl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid && !fl_ready && !fl_killed |=> fl_valid && $stable(
      {fl_tag, fl_reg, fl_bmask, fl_restore, fl_data}
  ));

  // A restore fill may carry no byte; wb counts it all the same
  a_fl_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid && !fl_restore |-> fl_bmask != '0);

  a_fl_agnostic_ones :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid && !fl_restore |-> &fl_data);

  // One source at a time on the line stream and on the fill port
  a_lq_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_lq_valid && k_lq_valid));

  a_fl_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {c_fl_valid, lf_fl_valid, r_fl_valid}
  ));

  a_list_item_shape :
  assert property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_list |-> !c_lq_valid);

  // Engines never hold passes at the same time, and restores run alone
  a_engines_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(contig_busy && list_busy));

  a_take_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_nxt_take && e_pass_take));

  a_restore_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rest_busy |-> !nxt_take);

  a_rs_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_req_valid && rs_req_ready |-> !contig_busy && !list_busy);

  // Piece stream handshake and shape
  a_ps_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ps_valid && !ps_ready && !ps_killed |=> ps_valid && $stable(
      {ps_ent, ps_tag, ps_kind, ps_last, ps_pvalid, ps_line, ps_piece}
  ));

  a_ps_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ps_valid && !ps_last |-> ps_pvalid != 4'd0);

  genvar gk;
  generate
    for (gk = 0; gk < 4; gk = gk + 1) begin : g_piece
      wire [`OJV_PC_W-1:0] piece = ps_piece[gk*`OJV_PC_W+:`OJV_PC_W];
      a_ps_valid_bit :
      assert property (@(posedge clk) disable iff (!rst_n)
          ps_valid |-> piece[`OJV_PC_VALID] == ps_pvalid[gk]);
      a_ps_in_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          ps_valid && ps_pvalid[gk] |-> {1'b0, piece[`OJV_PC_OFF]} + {4'd0, piece[`OJV_PC_LEN]} < 7'd64);
      a_ps_in_reg :
      assert property (@(posedge clk) disable iff (!rst_n)
          ps_valid && ps_pvalid[gk] |-> {1'b0, piece[`OJV_PC_RBY]} + {4'd0, piece[`OJV_PC_LEN]} < 7'd64);
      a_ps_unused_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          ps_valid && !ps_pvalid[gk] |-> piece == '0);
    end
  endgenerate

  // Item shape
  a_line_bmask :
  assert property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_line |-> lq_bmask != '0);

  a_end_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && !lq_line |-> lq_last && lq_bmask == '0);

  // Contiguous store items carry their page; list store items get theirs in xlat
  a_pre_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && lq_store |-> lq_pre == c_lq_valid);

  // Only a load line on a checked page carries a check status
  a_status_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && !(lq_pre && lq_kind == `OJV_ITEM_LOAD) |-> lq_status == `OJV_TLB_OK);

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) lq_valid |-> lq_status != `OJV_TLB_RETRY);

  a_fof_load :
  assert property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_store |-> !lq_fof);

  a_va_line :
  assert property (@(posedge clk) disable iff (!rst_n) lq_valid |-> lq_va[$clog2(
      VLEN/8
  )-1:0] == '0);

  // Pass end
  a_done_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_done_valid |-> lq_fire && lq_last && !lq_killed && pass_done_ent == lq_ent);

  a_last_gives_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_last && !lq_killed |-> pass_done_valid);

  a_fills_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_last && !lq_store && fl_valid |-> fl_tag != lq_tag);

  // Take and mask reads
  a_take_named :
  assert property (@(posedge clk) disable iff (!rst_n) nxt_take |-> nxt_valid);

  a_take_check_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      nxt_take && nxt_pass == `OJV_PASS_CHECK |-> nxt_store && e_pass_take);

  a_take_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      nxt_take |-> !(kill_valid && (nxt_store ? kill_ent[nxt_ent] : kill_mask[nxt_rec[`OJV_OP_TAG]])));

  a_img_at_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_img_rd_valid |-> nxt_take && img_rd_ent == nxt_ent && nxt_store && !nxt_rec[`OJV_OP_VM]);

  a_img_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_img_rd_valid && e_img_rd_valid));

  // Setup slots: the mask landing stage is never blocked when an op reaches it
  a_setup_slots :
  assert property (@(posedge clk) disable iff (!rst_n) setup_count <= 3'd4);

  a_setup_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !setup_overrun);

  // Element engine setup: every entry and the walker's pass hold their own
  // read ID, and a landing writes only the entry that waits for it
  function automatic bit setup_ids_distinct();
    for (int i = 0; i < 3; i++) begin
      if (!setup_valid[i]) continue;
      if (walker_holds && setup_id[i*3+:3] == walker_id) return 1'b0;
      for (int j = i + 1; j < 3; j++) begin
        if (setup_valid[j] && setup_id[i*3+:3] == setup_id[j*3+:3]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit setup_landing_owned();
    int hits = 0;
    for (int i = 0; i < 3; i++) begin
      if (!setup_valid[i] || setup_id[i*3+:3] != land_id) continue;
      hits++;
      if (land_owner == 2'd1 ? (!setup_mask_req[i] || setup_mask_have[i]) :
          (!setup_idx_req[i] || setup_idx_have[i]))
        return 1'b0;
    end
    return hits <= 1;
  endfunction

  a_setup_id_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) setup_ids_distinct());

  a_setup_landing_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_owner != 2'd0 |-> setup_landing_owned());

  // Port A: one owner per read, st data exactly two cycles after its grant
  a_st_grant_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      pa_st_req_valid && pa_st_req_ready |-> m_vrfa_valid && m_vrfa_reg == pa_st_req_reg);

  a_st_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      pa_st_req_valid && pa_st_req_ready |-> ##2 pa_st_rsp_valid);

  a_st_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pa_st_rsp_valid |-> $past(
      pa_st_req_valid && pa_st_req_ready, 2
  ));

  a_agu_read_at_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_req_grant |->
      c_nxt_take && !nxt_store && !nxt_rec[`OJV_OP_VM] && m_vrfa_reg == nxt_rec[`OJV_OP_VMASK]);

  a_port_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pa_st_req_valid && pa_st_req_ready, mask_req_grant, list_req_grant}
  ));

  a_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vrfa_valid == (pa_st_req_valid && pa_st_req_ready || mask_req_grant || list_req_grant));

  a_contend_one_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      porta_contend |-> (pa_st_req_ready != (mask_req_grant || list_req_grant)));

  // Items of one pass are consecutive and in element order
  reg open_reg;
  reg [ENT_W-1:0] open_ent_reg;
  reg [5:0] open_tag_reg;
  reg open_store_reg;
  reg [9:0] open_elem_reg;
  wire open_killed = kill_valid && (open_store_reg ? kill_ent[open_ent_reg] : kill_mask[open_tag_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (lq_fire && !lq_killed) begin
      open_reg       <= !lq_last;
      open_ent_reg   <= lq_ent;
      open_tag_reg   <= lq_tag;
      open_store_reg <= lq_store;
      open_elem_reg  <= lq_elem;
    end else if (open_reg && open_killed) begin
      open_reg <= 1'b0;
    end
  end

  a_pass_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_fire && !lq_killed && open_reg && !open_killed |->
      lq_ent == open_ent_reg && lq_tag == open_tag_reg);

  a_elem_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_line && !lq_killed && open_reg && !open_killed |-> lq_elem >= open_elem_reg);

  // Poisoned image granules. The checker keeps the bad granules of every
  // image read by entry and index, and the record of each entry's latest pass.
  localparam NGRAN = VLEN / `OJV_GRAN_W;

  reg [NGRAN-1:0] bad_tab[NUM_OPS][16];
  reg [`OJV_OP_W-1:0] rec_tab[NUM_OPS];
  reg [NUM_OPS-1:0] poisoned_reg;
  reg [1:0] rd_pipe_valid;
  reg [ENT_W-1:0] rd_pipe_ent[2];
  reg [3:0] rd_pipe_idx[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pipe_valid <= 2'b00;
      poisoned_reg  <= '0;
    end else begin
      rd_pipe_valid  <= {rd_pipe_valid[0], img_rd_valid};
      rd_pipe_ent[0] <= img_rd_ent;
      rd_pipe_idx[0] <= img_rd_idx;
      rd_pipe_ent[1] <= rd_pipe_ent[0];
      rd_pipe_idx[1] <= rd_pipe_idx[0];
      if (rd_pipe_valid[1]) bad_tab[rd_pipe_ent[1]][rd_pipe_idx[1]] <= img_rd_bad;
      if (nxt_take) begin
        rec_tab[nxt_ent] <= nxt_rec;
        poisoned_reg[nxt_ent] <= 1'b0;
      end
      if (poison_valid) poisoned_reg[poison_ent] <= 1'b1;
    end
  end

  // Element i of an entry's pass is poisoned when its mask bit or, for an
  // active element, its index came from a bad granule
  function automatic bit elem_poisoned(input [ENT_W-1:0] ent, input [9:0] i, input bit active);
    reg [`OJV_OP_W-1:0] rec;
    reg [12:0] ib;
    reg [3:0] first;
    begin
      rec = rec_tab[ent];
      first = rec[`OJV_OP_VM] ? 4'd0 : 4'd1;
      ib = {3'b000, i} << rec[`OJV_OP_IEEW];
      elem_poisoned = (!rec[`OJV_OP_VM] && bad_tab[ent][0][i[8:6]]) ||
          (active && rec[`OJV_OP_MOP] != `OJV_MOP_UNIT && rec[`OJV_OP_MOP] != `OJV_MOP_STRIDE &&
           bad_tab[ent][4'(first+4'(ib[12:6]))][ib[5:3]]);
    end
  endfunction

  // A contiguous store line carries no byte of a poisoned element
  function automatic bit line_poisoned(input [ENT_W-1:0] ent, input [63:0] va,
                                       input [VLEN/8-1:0] bmask);
    reg [`OJV_OP_W-1:0] rec;
    reg [63:0] d;
    reg [63:0] e;
    begin
      rec = rec_tab[ent];
      line_poisoned = 1'b0;
      for (int k = 0; k < VLEN / 8; k++) begin
        d = va + 64'(k) - rec[`OJV_OP_BASE];
        e = d >> rec[`OJV_OP_EEW];
        if (bmask[k] && !rec[`OJV_OP_VM] && bad_tab[ent][0][e[8:6]]) line_poisoned = 1'b1;
      end
    end
  endfunction

  wire ps_perform = ps_store && !check_ent_reg[ps_ent];

  a_poison_once :
  assert property (@(posedge clk) disable iff (!rst_n) poison_valid |-> !poisoned_reg[poison_ent]);

  a_poison_check_pass :
  assert property (@(posedge clk) disable iff (!rst_n) poison_valid |-> check_ent_reg[poison_ent]);

  a_poison_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_valid |-> poison_elem >= rec_tab[poison_ent][`OJV_OP_VSTART] &&
      poison_elem < rec_tab[poison_ent][`OJV_OP_EVL] &&
      elem_poisoned(
      poison_ent, poison_elem, 1'b1
  ));

  a_img_err_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_img_err_valid && e_img_err_valid));

  a_img_err_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) agu_err_valid |-> $past(
      rd_pipe_valid[1]
  ) && $past(
      img_rd_bad
  ) != '0);

  generate
    for (gk = 0; gk < 4; gk = gk + 1) begin : g_poison
      wire [`OJV_PC_W-1:0] piece = ps_piece[gk*`OJV_PC_W+:`OJV_PC_W];
      a_perform_not_poisoned :
      assert property (@(posedge clk) disable iff (!rst_n)
          ps_valid && ps_ready && !ps_killed && ps_perform && ps_pvalid[gk] |->
          !elem_poisoned(
          ps_ent, piece[`OJV_PC_ELEM], 1'b1
      ));
    end
  endgenerate

  a_contig_not_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_lq_valid && lq_ready && lq_kind == `OJV_ITEM_STORE && !lq_killed |->
      !line_poisoned(
      lq_ent, lq_va, lq_bmask
  ));

  c_poison :
  cover property (@(posedge clk) disable iff (!rst_n) poison_valid);

  c_img_err :
  cover property (@(posedge clk) disable iff (!rst_n) agu_err_valid);

  // Coverage
  c_contend :
  cover property (@(posedge clk) disable iff (!rst_n) porta_contend);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && walk_busy);

  c_kill_item :
  cover property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_killed);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_last && lq_line ##1 lq_fire && lq_line);

  c_fill_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && !fl_ready && walk_busy);

  c_list_line :
  cover property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_ready && lq_list);

  c_list_ord :
  cover property (@(posedge clk) disable iff (!rst_n) lq_valid && lq_ready && lq_ord);

  c_split_piece :
  cover property (@(posedge clk) disable iff (!rst_n) ps_valid && ps_ready && ps_pvalid == 4'b1111 &&
      ps_line[0+:58] != ps_line[58+:58]);

  c_restore :
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && fl_ready && fl_restore);

  c_dest_info :
  cover property (@(posedge clk) disable iff (!rst_n) ri_valid);

endmodule

bind ojv_agu ojv_agu_chk #(
    .VLEN   (VLEN),
    .NUM_OPS(NUM_OPS)
) u_agu_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .nxt_valid      (nxt_valid),
    .nxt_take       (nxt_take),
    .nxt_ent        (nxt_ent),
    .nxt_pass       (nxt_pass),
    .nxt_rec        (nxt_rec),
    .pass_done_valid(pass_done_valid),
    .pass_done_ent  (pass_done_ent),
    .kill_valid     (kill_valid),
    .kill_ent       (kill_ent),
    .kill_mask      (kill_mask),
    .abort_valid    (abort_valid),
    .abort_tag      (abort_tag),
    .m_vrfa_valid   (m_vrfa_valid),
    .m_vrfa_reg     (m_vrfa_reg),
    .pa_st_req_valid(pa_st_req_valid),
    .pa_st_req_ready(pa_st_req_ready),
    .pa_st_req_reg  (pa_st_req_reg),
    .pa_st_rsp_valid(pa_st_rsp_valid),
    .img_rd_valid   (img_rd_valid),
    .img_rd_ent     (img_rd_ent),
    .c_img_rd_valid (c_img_rd_valid),
    .e_img_rd_valid (e_img_rd_valid),
    .img_rd_idx     (img_rd_idx),
    .img_rd_bad     (img_rd_bad),
    .poison_valid   (poison_valid),
    .poison_ent     (poison_ent),
    .poison_elem    (poison_elem),
    .agu_err_valid  (agu_err_valid),
    .c_img_err_valid(c_img_err_valid),
    .e_img_err_valid(e_img_err_valid),
    .check_ent_reg  (u_link.check_ent_reg),
    .lq_valid       (lq_valid),
    .lq_ready       (lq_ready),
    .lq_kind        (lq_kind),
    .lq_last        (lq_last),
    .lq_ent         (lq_ent),
    .lq_tag         (lq_tag),
    .lq_fof         (lq_fof),
    .lq_va          (lq_va),
    .lq_pre         (lq_pre),
    .lq_ppn         (lq_ppn),
    .lq_status      (lq_status),
    .lq_bmask       (lq_bmask),
    .lq_elem        (lq_elem),
    .lq_reg         (lq_reg),
    .lq_rel         (lq_rel),
    .lq_rot         (lq_rot),
    .fl_valid       (fl_valid),
    .fl_ready       (fl_ready),
    .fl_tag         (fl_tag),
    .fl_reg         (fl_reg),
    .fl_bmask       (fl_bmask),
    .fl_restore     (fl_restore),
    .fl_data        (fl_data),
    .lq_list        (lq_list),
    .lq_ord         (lq_ord),
    .ri_valid       (ri_valid),
    .rs_req_valid   (rs_req_valid),
    .rs_req_ready   (rs_req_ready),
    .rs_req_tag     (rs_req_tag),
    .porta_contend  (porta_contend),
    .setup_count    (setup_count),
    .setup_overrun  (setup_overrun),
    .walk_busy      (walk_busy),
    .mask_req_grant (mask_req_grant),
    .list_req_grant (list_req_grant),
    .c_nxt_take     (c_nxt_take),
    .e_pass_take    (e_pass_take),
    .c_lq_valid     (c_lq_valid),
    .k_lq_valid     (k_lq_valid),
    .c_fl_valid     (c_fl_valid),
    .lf_fl_valid    (lf_fl_valid),
    .r_fl_valid     (r_fl_valid),
    .contig_busy    (u_link.contig_busy),
    .list_busy      (u_link.list_busy),
    .rest_busy      (rest_busy),
    .setup_valid    (u_elem.u_setup.e_valid_reg),
    .setup_id       (u_elem.u_setup.e_id_reg),
    .setup_mask_req (u_elem.u_setup.e_mask_req_reg),
    .setup_mask_have(u_elem.u_setup.e_mask_have_reg),
    .setup_idx_req  (u_elem.u_setup.e_idx_req_reg),
    .setup_idx_have (u_elem.u_setup.e_idx_have_reg),
    .land_valid     (u_elem.u_setup.land_valid),
    .land_owner     (u_elem.u_setup.land_own),
    .land_id        (u_elem.u_setup.land_id),
    .walker_holds   (!u_elem.u_setup.walk_free),
    .walker_id      (u_elem.u_setup.walk_rd_id),
    .ps_valid       (ps_valid),
    .ps_ready       (ps_ready),
    .ps_ent         (ps_ent),
    .ps_tag         (ps_tag),
    .ps_kind        (ps_kind),
    .ps_last        (ps_last),
    .ps_pvalid      (ps_pvalid),
    .ps_line        (ps_line),
    .ps_piece       (ps_piece)
);
