// Full design. A unit joins with one line, after the lists it depends on.
-f rtl/common.f
-f rtl/sram_models.f
-f rtl/core/core.f
-f rtl/host/qmgr.f
-f rtl/regs.f
-f rtl/shared.f
-f rtl/keygen/keygen.f
rtl/keygen/srg_keygen_fetch.sv
rtl/top/srg_status.sv
rtl/top/srg_cores.sv
rtl/top/srg_top.sv
