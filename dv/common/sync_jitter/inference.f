// rtl/chw_inference.f with the synchronizer model (common.f swapped)
-f dv/common/sync_jitter/common.f
-f rtl/macros.f
-f rtl/mesh.f
-f rtl/mesh/ni_barrier.f
-f rtl/core/core.f
-f rtl/host/host.f
-f rtl/top.f
