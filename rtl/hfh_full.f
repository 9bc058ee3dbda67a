-f rtl/hfh.f
