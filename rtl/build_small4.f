-f rtl/dsc.f
-GONUS=8
-GALLOCS=512
-GFH_ALLOCS=1
-GMAX_SPLITS=1
-GLOOKAHEAD=2
-GMAX_RECORDS=1024
-GREPORT_DEPTH=1024
-GOUTCOME_FRAMES=4
-GWAVELENGTHS=4
