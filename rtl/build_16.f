-F akt.f
-GNUM_LINKS=16
