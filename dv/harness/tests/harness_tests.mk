HARNESS_DIR := dv/harness
HARNESS_BUILD := $(BUILD)/harness_tests
HARNESS_CXX ?= g++
HARNESS_CXXFLAGS := -O2 -std=c++17 -pthread -Wall -Wextra
HARNESS_MODELS := $(HARNESS_DIR)/ldpc.cpp $(HARNESS_DIR)/qlc_channel.cpp
HARNESS_HEADERS := $(HARNESS_DIR)/ldpc.h $(HARNESS_DIR)/qlc_channel.h \
  $(HARNESS_DIR)/tests/test_check.h
HARNESS_TESTS := test_ldpc test_channel test_retention_setting test_valley_study test_wordline_profile test_interpolation \
  test_temperature test_plane_shift test_packets
HARNESS_BINARIES := $(addprefix $(HARNESS_BUILD)/,$(HARNESS_TESTS))

.PHONY: harness-tests

# Every test runs even after a failure, and the target fails if any did.
harness-tests: $(HARNESS_BINARIES)
	@status=0; \
	for test in $(HARNESS_BINARIES); do \
	  echo "== $$test"; \
	  $$test || status=1; \
	done; \
	exit $$status

$(HARNESS_BUILD)/%: $(HARNESS_DIR)/tests/%.cpp $(HARNESS_MODELS) $(HARNESS_HEADERS)
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -o $@ $< $(HARNESS_MODELS)

# The interpolation check runs the reference model's own arithmetic and cache model.
$(HARNESS_BUILD)/test_interpolation: $(HARNESS_DIR)/tests/test_interpolation.cpp $(HARNESS_DIR)/ref_model.cpp \
  $(HARNESS_DIR)/ref_model.h $(HARNESS_DIR)/rrm_fields.h $(HARNESS_MODELS) $(HARNESS_HEADERS)
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -o $@ $< $(HARNESS_DIR)/ref_model.cpp $(HARNESS_MODELS)

# The temperature check runs the reference model's term and predictions as well as the channel.
$(HARNESS_BUILD)/test_temperature: $(HARNESS_DIR)/tests/test_temperature.cpp $(HARNESS_DIR)/ref_model.cpp \
  $(HARNESS_DIR)/ref_model.h $(HARNESS_DIR)/rrm_fields.h $(HARNESS_MODELS) $(HARNESS_HEADERS)
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -o $@ $< $(HARNESS_DIR)/ref_model.cpp $(HARNESS_MODELS)

# The packet check runs the reference model's packets, groups and group steps.
$(HARNESS_BUILD)/test_packets: $(HARNESS_DIR)/tests/test_packets.cpp $(HARNESS_DIR)/ref_model.cpp \
  $(HARNESS_DIR)/ref_model.h $(HARNESS_DIR)/rrm_fields.h $(HARNESS_MODELS) $(HARNESS_HEADERS)
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -o $@ $< $(HARNESS_DIR)/ref_model.cpp $(HARNESS_MODELS)
