-f rtl/svl2.f
