+define+IMB_SMALL
-f rtl/imb.f
