# whole design at one and two apertures, linted and elaborated beside the shipped build of four

TOP_VARIANT_DIR := $(BUILD)/variants
TOP_VARIANTS := 1 2
TOP_VARIANT_FLISTS := $(foreach n,$(TOP_VARIANTS),$(TOP_VARIANT_DIR)/apz_scppm_n$(n).f)
LINT_TOPS += $(foreach n,$(TOP_VARIANTS),apz_scppm:$(TOP_VARIANT_DIR)/apz_scppm_n$(n).f)

$(TOP_VARIANT_DIR)/apz_scppm_n%.f: rtl/apz_scppm.f
	mkdir -p $(@D)
	{ echo "-GN_APERTURE=$*"; cat rtl/apz_scppm.f; } >$@

lint elab: $(TOP_VARIANT_FLISTS)
