-f rtl/common/common_sva.f
-f rtl/collar/collar_sva.f
-f rtl/tbus/tbus_sva.f
-f rtl/agen/agen_sva.f
-f rtl/seq/seq_sva.f
-f rtl/sched/sched_sva.f
-f rtl/ra1/ra1_sva.f
-f rtl/ra2/ra2_sva.f
-f rtl/rrf/rrf_sva.f
-f rtl/rdist/rdist_sva.f
-f rtl/access/access_sva.f
-f rtl/fuse/fuse_sva.f
-f rtl/flog/flog_sva.f
-f rtl/top/top_sva.f
