+incdir+dv/unit/timebase
