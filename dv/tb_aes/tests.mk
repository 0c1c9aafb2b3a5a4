# AES MODEL SELF-TEST
# The model's AES-128 against the FIPS-197 and SP 800-38A vectors and against
# OpenSSL's libcrypto on random keys, with the sample extraction. It needs no
# simulator.
AES_MODEL_DIR := $(BUILD)/aes_model
AES_MODEL_BIN := $(AES_MODEL_DIR)/aes_selftest
AES_MODEL_SRC := dv/model/aes_selftest.cpp dv/model/ldm_aes.cpp

.PHONY: test-aes-model

$(AES_MODEL_BIN): $(AES_MODEL_SRC) dv/model/ldm_aes.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -I$(CURDIR)/dv/model -o $@ $(AES_MODEL_SRC) -lcrypto

test-aes-model: $(AES_MODEL_BIN)
	@$(AES_MODEL_BIN)
