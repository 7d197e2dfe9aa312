+define+IMB_LAYOUT
-f rtl/imb.f
