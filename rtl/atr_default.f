-f rtl/atr_min.f
rtl/host/atr_tel.sv
