rtl/pkg/hmb_pkg.sv
rtl/build/sweep/hmb_build_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/collar/collar.f
-f rtl/tbus/tbus.f
-f rtl/agen/agen.f
-f rtl/seq/seq.f
-f rtl/sched/sched.f
-f rtl/ra1/ra1.f
-f rtl/ra2/ra2.f
-f rtl/rrf/rrf.f
-f rtl/rdist/rdist.f
-f rtl/access/access.f
-f rtl/fuse/fuse.f
-f rtl/flog/flog.f
rtl/top/hmb_ctrl.sv
rtl/top/hmb_top.sv
