+define+SVL2_IO
-f rtl/svl2.f
