# ojv_agu_link alone, product parameters
OJV_DESIGN = ojv_agu_link
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
