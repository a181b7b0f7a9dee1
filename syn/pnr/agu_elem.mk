# ojv_agu_elem alone at VLEN 128: every stage of the product, a quarter of
# its width (61,123 cells at VLEN 512)
OJV_DESIGN = ojv_agu_elem
OJV_PARAMS = VLEN 128
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
