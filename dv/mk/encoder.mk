# encoder slot stream against the model's encoder: back-pressure, every mode and rate,
# throughput, wrong-length frames, soft and hard resets

TESTS += test-encoder
LINT_TOPS += apz_encoder:rtl/apz_encoder.f

ENCODER_DIR := $(BUILD)/encoder

$(ENCODER_DIR)/Vtb_encoder: rtl/apz_encoder.f $(shell cat rtl/apz_encoder.f) \
		dv/tb/encoder/tb_encoder.sv dv/tb/apz_model_pkg.sv $(MODEL_SRCS)
	mkdir -p $(ENCODER_DIR)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_encoder -Mdir $(ENCODER_DIR) -o Vtb_encoder \
		-f rtl/apz_encoder.f dv/tb/apz_model_pkg.sv dv/tb/encoder/tb_encoder.sv \
		$(abspath $(MODEL_SRCS)) -CFLAGS "-I$(abspath $(MODEL_INC))" >$(ENCODER_DIR).build.log 2>&1 \
		|| (tail -n 30 $(ENCODER_DIR).build.log; false)

$(call RESULT,test-encoder): $(ENCODER_DIR)/Vtb_encoder

test-encoder: $(ENCODER_DIR)/Vtb_encoder
	$(ENCODER_DIR)/Vtb_encoder +verilator+seed+7 +verilator+rand+reset+2 $(call COV_RUN,$@)
