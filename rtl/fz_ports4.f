// reduced build for layout, 4 ports
-GNUM_PORTS=4
-f rtl/fz.f
