// Shared field definitions for Oujda-VLSU
`ifndef OJV_DEFS_VH
`define OJV_DEFS_VH

// Memory-op field encodings (RVV 1.0 instruction fields)
`define OJV_MOP_UNIT 2'd0
`define OJV_MOP_IDXU 2'd1
`define OJV_MOP_STRIDE 2'd2
`define OJV_MOP_IDXO 2'd3

`define OJV_UMOP_RAW_UNIT 5'b00000
`define OJV_UMOP_RAW_WHOLE 5'b01000
`define OJV_UMOP_RAW_MASK 5'b01011
`define OJV_UMOP_RAW_FOF 5'b10000

// Decoded unit-stride flavour
`define OJV_UMOP_NORMAL 2'd0
`define OJV_UMOP_WHOLE 2'd1
`define OJV_UMOP_MASK 2'd2
`define OJV_UMOP_FOF 2'd3

// Exception causes
`define OJV_CAUSE_ILLEGAL 5'd2
`define OJV_CAUSE_LOAD_ACCESS 5'd5
`define OJV_CAUSE_STORE_ACCESS 5'd7
`define OJV_CAUSE_LOAD_PAGE 5'd13
`define OJV_CAUSE_STORE_PAGE 5'd15
`define OJV_CAUSE_HW_ERROR 5'd19

// TLB reply status
`define OJV_TLB_OK 2'd0
`define OJV_TLB_PAGE_FAULT 2'd1
`define OJV_TLB_ACCESS_FAULT 2'd2
`define OJV_TLB_RETRY 2'd3

// AXI response codes
`define OJV_AXI_OKAY 2'b00
`define OJV_AXI_SLVERR 2'b10
`define OJV_AXI_DECERR 2'b11

// SECDED granule and check bits
`define OJV_GRAN_W 64
`define OJV_CHK_W 8

// Error log causes
`define OJV_LOG_W 4
`define OJV_LOG_BRESP_SLVERR 4'd1
`define OJV_LOG_BRESP_DECERR 4'd2
`define OJV_LOG_WR_TIMEOUT 4'd3
`define OJV_LOG_SLOT_DBE 4'd4
`define OJV_LOG_IMG_DBE 4'd5
`define OJV_LOG_PERFORM_FAULT 4'd6
`define OJV_LOG_LOAD_DBE 4'd7

// AGU pass kinds
`define OJV_PASS_LOAD 2'd0
`define OJV_PASS_CHECK 2'd1
`define OJV_PASS_PERFORM 2'd2

// Line-stream item kinds (agu to xlat)
`define OJV_ITEM_LOAD 2'd0
`define OJV_ITEM_STORE 2'd1
`define OJV_ITEM_LOAD_END 2'd2
`define OJV_ITEM_STORE_END 2'd3

// Piece list of an element-list line: OJV_PIECES pieces of OJV_PC_W bits,
// piece k at bits [k*OJV_PC_W +: OJV_PC_W]
`define OJV_PIECES 8
`define OJV_PC_VALID 0
`define OJV_PC_OFF 6:1
`define OJV_PC_LEN 9:7
`define OJV_PC_REL 12:10
`define OJV_PC_RBY 18:13
`define OJV_PC_ELEM 28:19
`define OJV_PC_W 29
`define OJV_PCS_W 232

// Read descriptor kinds
`define OJV_DESC_CONTIG 2'd0
`define OJV_DESC_STRIDED 2'd1
`define OJV_DESC_INDEX 2'd2

// Fixed widths
`define OJV_TAG_W 6
`define OJV_NUM_TAGS 64
`define OJV_SEQ_W 7
`define OJV_ELEM_W 10
`define OJV_PREG_W 7
`define OJV_VA_W 64
`define OJV_VPN_W 52
`define OJV_PPN_W 36
`define OJV_PAGE_OFF_W 12
`define OJV_CAUSE_W 5

// Decoded op record (disp to ord, ord to agu and st)
`define OJV_OP_TAG 5:0
`define OJV_OP_SEQ 12:6
`define OJV_OP_STORE 13
`define OJV_OP_MOP 15:14
`define OJV_OP_UMOP 17:16
`define OJV_OP_NF 20:18
`define OJV_OP_EEW 22:21
`define OJV_OP_IEEW 24:23
`define OJV_OP_DEMUL 26:25
`define OJV_OP_IEMUL 28:27
`define OJV_OP_VM 29
`define OJV_OP_VTA 30
`define OJV_OP_VMA 31
`define OJV_OP_EVL 41:32
`define OJV_OP_VL 51:42
`define OJV_OP_VSTART 61:52
`define OJV_OP_BASE 125:62
`define OJV_OP_STRIDE 189:126
`define OJV_OP_VD 196:190
`define OJV_OP_VS2 203:197
`define OJV_OP_VMASK 210:204
`define OJV_OP_VDOLD 217:211
`define OJV_OP_NREGS 221:218
`define OJV_OP_NIMG 225:222
`define OJV_OP_PGRES 236:226
`define OJV_OP_W 237

`endif
