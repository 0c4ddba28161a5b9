-f rtl/tmg_common.f
