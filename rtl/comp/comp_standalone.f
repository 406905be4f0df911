-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/comp/comp.f
