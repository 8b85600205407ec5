// reduced build for layout, one port
-GNUM_PORTS=1
-f rtl/fz.f
