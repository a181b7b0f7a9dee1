// Bound checker of ojv_agu_coal

`include "ojv_defs.vh"
module ojv_agu_coal_chk #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                                    ps_valid,
    input wire                                    ps_ready,
    input wire [             $clog2(NUM_OPS)-1:0] ps_ent,
    input wire [                  `OJV_TAG_W-1:0] ps_tag,
    input wire [                             1:0] ps_kind,
    input wire                                    ps_last,
    input wire [                             3:0] ps_pvalid,
    input wire [4*(`OJV_VA_W-$clog2(VLEN/8))-1:0] ps_line,
    input wire [                 4*`OJV_PC_W-1:0] ps_piece,

    input wire                       lq_valid,
    input wire                       lq_ready,
    input wire [                1:0] lq_kind,
    input wire                       lq_last,
    input wire [$clog2(NUM_OPS)-1:0] lq_ent,
    input wire [     `OJV_TAG_W-1:0] lq_tag,
    input wire                       lq_fof,
    input wire [      `OJV_VA_W-1:0] lq_va,
    input wire [         VLEN/8-1:0] lq_bmask,
    input wire [    `OJV_ELEM_W-1:0] lq_elem,
    input wire [    `OJV_PREG_W-1:0] lq_reg,
    input wire                       lq_list,
    input wire                       lq_ord,
    input wire                       lq_check,
    input wire [     `OJV_PCS_W-1:0] lq_pieces,

    // Internal
    input wire [3:0] used_count,
    input wire [3:0] open_count,
    input wire [3:0] closed_count
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam PC_W = `OJV_PC_W;
  localparam NPC = `OJV_PIECES;

  wire lq_store = (lq_kind == `OJV_ITEM_STORE) || (lq_kind == `OJV_ITEM_STORE_END);
  wire lq_line = (lq_kind == `OJV_ITEM_LOAD) || (lq_kind == `OJV_ITEM_STORE);
  wire lq_killed = kill_valid && (lq_store ? kill_ent[lq_ent] : kill_mask[lq_tag]);
  wire lq_fire = lq_valid && lq_ready;
  wire ps_store = (ps_kind == `OJV_ITEM_STORE);
  wire ps_killed = kill_valid && (ps_store ? kill_ent[ps_ent] : kill_mask[ps_tag]);

  // Byte ranges of a piece list, and its shape: valid pieces first
  function automatic [VLEN/8-1:0] list_bmask(input [`OJV_PCS_W-1:0] pieces);
    reg [PC_W-1:0] pc;
    list_bmask = '0;
    for (int k = 0; k < NPC; k++) begin
      pc = pieces[k*PC_W+:PC_W];
      for (int b = 0; b < VLEN / 8; b++) begin
        if (pc[`OJV_PC_VALID] && b >= int'(pc[`OJV_PC_OFF]) &&
            b <= int'(pc[`OJV_PC_OFF]) + int'(pc[`OJV_PC_LEN]))
          list_bmask[b] = 1'b1;
      end
    end
  endfunction

  function automatic bit list_packed(input [`OJV_PCS_W-1:0] pieces);
    reg [PC_W-1:0] pc;
    bit gap;
    list_packed = pieces[`OJV_PC_VALID];
    gap = 1'b0;
    for (int k = 0; k < NPC; k++) begin
      pc = pieces[k*PC_W+:PC_W];
      if (!pc[`OJV_PC_VALID]) begin
        gap = 1'b1;
        if (pc != '0) list_packed = 1'b0;
      end else if (gap) begin
        list_packed = 1'b0;
      end
    end
  endfunction

  function automatic bit beat_ok(input [3:0] pvalid, input [4*PC_W-1:0] pieces);
    reg [PC_W-1:0] pc;
    beat_ok = 1'b1;
    for (int k = 0; k < 4; k++) begin
      pc = pieces[k*PC_W+:PC_W];
      if (pc[`OJV_PC_VALID] != pvalid[k]) beat_ok = 1'b0;
      if (!pvalid[k] && pc != '0) beat_ok = 1'b0;
      if (pvalid[k] && ({1'b0, pc[`OJV_PC_OFF]} + {4'd0, pc[`OJV_PC_LEN]} > 7'd63)) beat_ok = 1'b0;
    end
  endfunction

  // Handshakes
  a_ps_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !ps_ready);

  a_ps_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      ps_valid && !ps_ready && !ps_killed |=> ps_valid && $stable(
      {ps_ent, ps_tag, ps_kind, ps_last, ps_pvalid, ps_line, ps_piece}
  ));

  a_lq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && !lq_ready && !lq_killed |=> lq_valid && $stable(
      {lq_kind, lq_last, lq_ent, lq_tag, lq_fof, lq_va, lq_bmask, lq_elem, lq_reg, lq_list, lq_ord, lq_check,
       lq_pieces}
  ));

  // Piece stream shape
  a_ps_pieces :
  assume property (@(posedge clk) disable iff (!rst_n) ps_valid |-> beat_ok(ps_pvalid, ps_piece));

  // Item shape
  a_line_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && lq_line |-> lq_list && list_packed(
      lq_pieces
  ) && lq_bmask == list_bmask(
      lq_pieces
  ) && lq_elem == lq_pieces[`OJV_PC_ELEM]);

  a_end_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_valid && !lq_line |-> lq_last && lq_bmask == '0);

  // Ring: at most four open lines, closed lines ahead of them
  a_ring_used :
  assert property (@(posedge clk) disable iff (!rst_n) used_count <= 4'd8);

  a_ring_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= 4'd4);

  a_ring_sum :
  assert property (@(posedge clk) disable iff (!rst_n) closed_count + open_count == used_count);

  // One last item per pass, items of a pass consecutive and in element order
  reg open_reg;
  reg [ENT_W-1:0] open_ent_reg;
  reg [`OJV_TAG_W-1:0] open_tag_reg;
  reg open_store_reg;
  reg [`OJV_ELEM_W-1:0] open_elem_reg;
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
      lq_ent == open_ent_reg && lq_tag == open_tag_reg && lq_store == open_store_reg);

  a_elem_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_line && !lq_killed && open_reg && !open_killed |-> lq_elem >= open_elem_reg);

  // Coverage
  c_four_open :
  cover property (@(posedge clk) disable iff (!rst_n) open_count == 4'd4);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) used_count == 4'd8);

  c_full_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      lq_fire && lq_line && lq_pieces[(NPC-1)*PC_W+`OJV_PC_VALID]);

  c_end_item :
  cover property (@(posedge clk) disable iff (!rst_n) lq_fire && !lq_line);

  c_kill_held :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid && used_count != 4'd0);

  c_input_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ps_valid && !ps_ready);

endmodule

bind ojv_agu_coal ojv_agu_coal_chk #(
    .VLEN   (VLEN),
    .NUM_OPS(NUM_OPS)
) u_agu_coal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .kill_valid  (kill_valid),
    .kill_ent    (kill_ent),
    .kill_mask   (kill_mask),
    .ps_valid    (ps_valid),
    .ps_ready    (ps_ready),
    .ps_ent      (ps_ent),
    .ps_tag      (ps_tag),
    .ps_kind     (ps_kind),
    .ps_last     (ps_last),
    .ps_pvalid   (ps_pvalid),
    .ps_line     (ps_line),
    .ps_piece    (ps_piece),
    .lq_valid    (lq_valid),
    .lq_ready    (lq_ready),
    .lq_kind     (lq_kind),
    .lq_last     (lq_last),
    .lq_ent      (lq_ent),
    .lq_tag      (lq_tag),
    .lq_fof      (lq_fof),
    .lq_va       (lq_va),
    .lq_bmask    (lq_bmask),
    .lq_elem     (lq_elem),
    .lq_reg      (lq_reg),
    .lq_list     (lq_list),
    .lq_ord      (lq_ord),
    .lq_check    (lq_check),
    .lq_pieces   (lq_pieces),
    .used_count  (used_count),
    .open_count  (open_count),
    .closed_count(closed_count)
);
