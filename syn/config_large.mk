include $(UMT_ROOT)/syn/config.mk

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
