UNIT_TESTS += model_directed

model_directed_TOP := tb_model
model_directed_FILES := dv/model/model.f dv/model/tests/tb_model.sv
model_directed_SEEDS := 1

UNIT_TESTS += model_random

model_random_TOP := tb_model_random
model_random_FILES := dv/model/model.f dv/model/tests/tb_model_random.sv
model_random_SEEDS := 1 2

UNIT_TESTS += model_random_wavelengths

model_random_wavelengths_TOP := tb_model_random
model_random_wavelengths_FILES := dv/model/model.f dv/model/tests/tb_model_random.sv
model_random_wavelengths_SEEDS := 1 2
model_random_wavelengths_PARAMS := WAVELENGTHS=4

UNIT_TESTS += model_random_protect

model_random_protect_TOP := tb_model_random
model_random_protect_FILES := dv/model/model.f dv/model/tests/tb_model_random.sv
model_random_protect_SEEDS := 1 2
model_random_protect_PARAMS := WAVELENGTHS=4 PROTECT=1
