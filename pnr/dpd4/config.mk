# =============================================================================
# config.mk
# Layout of Nisida-DPD-4
# =============================================================================

export DESIGN_NAME     = nsd_dpd4
export DESIGN_NICKNAME = dpd4

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
