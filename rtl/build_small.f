-F eam.f
-GBANKS=2
-GPATTERNS_PER_BANK=1024
-GLANES=2
-GCOMB_CAP=256
