# ojv_agu_link alone, product parameters. Its 2,848 ports need a die
# perimeter of at least 274 um, far more than its few hundred cells fill at
# the config's utilization, so the run sets the die and core itself.
OJV_DESIGN = ojv_agu_link
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 80 80
export CORE_AREA = 2 2 78 78
