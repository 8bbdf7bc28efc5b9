# =============================================================================
# Makefile  Reference model library, self-checks and accuracy runs
# =============================================================================

ROOT   := $(abspath ../..)
BUILD  ?= $(ROOT)/build/model
CC     ?= cc
CFLAGS ?= -std=c99 -Wall -Wextra -Werror -O2
LDLIBS := -lm

MODEL_SOURCES := dgv_arith.c dgv_cost.c dgv_desc.c dgv_sweep.c dgv_run.c dgv_post.c \
                 dgv_scene.c
TESTS         := test_arith test_job test_dpi

MODEL_OBJECTS := $(addprefix $(BUILD)/,$(MODEL_SOURCES:.c=.o))
TEST_BINARIES := $(addprefix $(BUILD)/,$(TESTS))

.PHONY: all check accuracy clean

all: $(TEST_BINARIES)

$(BUILD)/%.o: %.c dgv_model.h dgv_sweep.h | $(BUILD)
	$(CC) $(CFLAGS) -c -o $@ $<

$(BUILD)/test_dpi: tests/test_dpi.c tests/test_util.h $(MODEL_OBJECTS) $(BUILD)/dgv_dpi.o
	$(CC) $(CFLAGS) -I. -o $@ $< $(MODEL_OBJECTS) $(BUILD)/dgv_dpi.o $(LDLIBS)

$(BUILD)/%: tests/%.c tests/test_util.h $(MODEL_OBJECTS) | $(BUILD)
	$(CC) $(CFLAGS) -I. -o $@ $< $(MODEL_OBJECTS) $(LDLIBS)

$(BUILD):
	mkdir -p $@

# -----------------------------------------------------------------------------
# Self-checks
# -----------------------------------------------------------------------------

# Both accuracy targets on one seed of each scene kind, half the jobs of
# make accuracy
CHECK_SEEDS ?= 1

check: $(TEST_BINARIES) $(BUILD)/accuracy
	@status=0; \
	for test in $(TEST_BINARIES); do $$test || status=1; done; \
	$(BUILD)/accuracy $(CHECK_SEEDS) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Accuracy and fixed-versus-double measurement
# -----------------------------------------------------------------------------

accuracy: $(BUILD)/accuracy
	$(BUILD)/accuracy

clean:
	rm -rf $(BUILD)
