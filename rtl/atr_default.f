-f rtl/atr_min.f
