# =============================================================================
# config.mk
# Layout of Nisida-DPD-1
# =============================================================================

export DESIGN_NAME     = nsd_dpd1
export DESIGN_NICKNAME = dpd1

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
