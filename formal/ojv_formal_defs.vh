// Shared definitions for the proofs: the product header with four tags
`ifndef OJV_DEFS_VH
`include "ojv_defs_product.vh"
`undef OJV_TAG_W
`define OJV_TAG_W 2
`undef OJV_NUM_TAGS
`define OJV_NUM_TAGS 4
`endif
