-f rtl/dsc.f
-GONUS=128
-GALLOCS=512
-GFH_ALLOCS=32
-GMAX_SPLITS=16
-GLOOKAHEAD=8
-GMAX_RECORDS=1024
-GREPORT_DEPTH=1024
-GOUTCOME_FRAMES=4
-GWAVELENGTHS=4
