# =============================================================================
# Makefile  Reference model library, self-checks and accuracy runs
# =============================================================================

ROOT   := $(abspath ../..)
BUILD  ?= $(ROOT)/build/model
CC     ?= cc
CFLAGS ?= -std=c99 -Wall -Wextra -Werror -O2
LDLIBS := -lm

MODEL_SOURCES := dgv_arith.c dgv_cost.c dgv_desc.c
TESTS         := test_arith

MODEL_OBJECTS := $(addprefix $(BUILD)/,$(MODEL_SOURCES:.c=.o))
TEST_BINARIES := $(addprefix $(BUILD)/,$(TESTS))

.PHONY: all check clean

all: $(TEST_BINARIES)

$(BUILD)/%.o: %.c dgv_model.h | $(BUILD)
	$(CC) $(CFLAGS) -c -o $@ $<

$(BUILD)/%: tests/%.c tests/test_util.h $(MODEL_OBJECTS) | $(BUILD)
	$(CC) $(CFLAGS) -I. -o $@ $< $(MODEL_OBJECTS) $(LDLIBS)

$(BUILD):
	mkdir -p $@

# -----------------------------------------------------------------------------
# Self-checks
# -----------------------------------------------------------------------------

check: $(TEST_BINARIES) $(BUILD)/dgv_dpi.o
	@status=0; \
	for test in $(TEST_BINARIES); do $$test || status=1; done; \
	exit $$status

clean:
	rm -rf $(BUILD)
