-f rtl/common.f
-f rtl/macros.f
-f rtl/mesh.f
-f rtl/mesh/ni_barrier.f
-f rtl/core/core.f
-f rtl/host/host.f
-f rtl/top.f
