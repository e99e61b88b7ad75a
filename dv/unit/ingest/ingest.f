+incdir+rtl
rtl/dsc_ingest_adv.v
rtl/dsc_ingest_port.v
rtl/dsc_ingest_sts.v
rtl/dsc_ingest.v
