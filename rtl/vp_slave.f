-f rtl/vp_default.f
-GVP_MASTER_EN=0
-GVP_EXTREF_EN=0
