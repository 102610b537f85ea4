# c reference model, linked by the testbenches over dpi, and its self-test

MODEL_INC := dv/model
MODEL_SRCS := $(addprefix dv/model/,apz_model_tables.c apz_model_encoder.c apz_model_channel.c \
	apz_model_pstat.c apz_model_fixed.c apz_model_float.c apz_model_dpi.c \
	apz_model_combine.c)
MODEL_HDRS := dv/model/apz_model.h dv/model/apz_model_internal.h

BUILD ?= build
CC ?= gcc
CFLAGS_MODEL ?= -O2 -Wall -Wextra -Werror -std=c11
MODEL_BUILD := $(BUILD)/model

TESTS += model-selftest

$(MODEL_BUILD)/apz_model_selftest: $(MODEL_SRCS) $(MODEL_HDRS) dv/model/apz_model_selftest.c
	mkdir -p $(MODEL_BUILD)
	$(CC) $(CFLAGS_MODEL) -I$(MODEL_INC) -o $@ $(MODEL_SRCS) dv/model/apz_model_selftest.c -lm

.PHONY: model-selftest
model-selftest: $(MODEL_BUILD)/apz_model_selftest
	$(MODEL_BUILD)/apz_model_selftest
