PACKER_FILES := $(COMMON_FILES) dv/checkers/dsc_packer_checker.sv dv/checkers/dsc_packer_bind.sv \
  +incdir+dv/unit/splitter dv/unit/packer/tb_dsc_packer.sv

UNIT_TESTS += packer_default packer_small packer_cache2 packer_one

packer_default_TOP := tb_dsc_packer
packer_default_FILES := $(PACKER_FILES)
packer_default_SEEDS := 1 2 3

packer_small_TOP := tb_dsc_packer
packer_small_FILES := $(PACKER_FILES)
packer_small_SEEDS := 1 2
packer_small_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1

packer_cache2_TOP := tb_dsc_packer
packer_cache2_FILES := $(PACKER_FILES)
packer_cache2_SEEDS := 1 2
packer_cache2_PARAMS := CACHE_DEPTH=2

packer_one_TOP := tb_dsc_packer
packer_one_FILES := $(PACKER_FILES)
packer_one_SEEDS := 1 2
packer_one_PARAMS := WAVELENGTHS=1
