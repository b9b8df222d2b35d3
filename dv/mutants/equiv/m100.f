-f rtl/common.f
-f rtl/macros.f
-f rtl/mesh.f
