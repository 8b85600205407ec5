// build without transparent clock, peer delay and ipv6
-GUSE_TC=0
-GUSE_P2P=0
-GUSE_IPV6=0
-f rtl/fz.f
