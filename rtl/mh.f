-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/fft/fft.f
-f rtl/chest/chest.f
-f rtl/eq/eq.f
-f rtl/idft/idft.f
-f rtl/demap/demap.f
-f rtl/rrec/rrec.f
-f rtl/harq/harq.f
-f rtl/crc/crc.f
-f rtl/enc/enc.f
-f rtl/tdec/tdec.f
-f rtl/ctl/ctl.f
-f rtl/bus/bus.f
-f rtl/regs/regs.f
-f rtl/top/top.f
