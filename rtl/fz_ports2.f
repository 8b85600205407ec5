// reduced build for layout, 2 ports
-GNUM_PORTS=2
-f rtl/fz.f
