+define+HFH_PNR
-f rtl/hfh.f
