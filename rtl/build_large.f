-F eam.f
-GBANKS=16
-GPATTERNS_PER_BANK=1024
-GLANES=4
-GCOMB_CAP=512
