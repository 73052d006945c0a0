+incdir+rtl/include
-f rtl/common/common.f
-f rtl/tx/cfr.f
-f rtl/tx/builder.f
-f rtl/tx/dpd.f
-f rtl/tx/path.f
-f rtl/regs/regs.f
-f rtl/engine/engine.f
-f rtl/top/top.f
