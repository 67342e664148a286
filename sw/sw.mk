# Kernels, memory images and golden traces

BUILD ?= build
PROG ?= sw/interp.c

SW_KERNELS := loops loops_bits straight interp recurse ptrchase sort selfmod vm_sv39
SW_CC := riscv64-unknown-elf-gcc
SW_CFLAGS := -march=rv64gc -mabi=lp64d -O2 -mcmodel=medany -ffreestanding -fno-common -Wall -Wextra -Werror
SW_LDFLAGS := -nostdlib -nostartfiles -static -T sw/link.ld -Wl,--no-warn-rwx-segments
SW_COMMON := sw/crt0.S sw/lib.c
SW_GOLDEN := python3 dv/scripts/golden.py

# Committed instructions per build, and what each trace must show. The long builds of make rates
# must match at least SW_RATE_MIN instructions after their marker.
SW_MIN_INSTRUCTIONS := 20000
SW_MAX_INSTRUCTIONS := 60000
SW_LONG_MIN_INSTRUCTIONS := 120000
SW_LONG_MAX_INSTRUCTIONS := 250000
SW_RATE_MIN := 100000
SW_CHECK_vm_sv39 := --csr 180 --priv S
SW_CHECK_selfmod := --patch
SW_MARKER := lk_rate_marker
SW_MARKER_vm_sv39 := vm_rate_marker
sw_marker = $(or $(SW_MARKER_$(1)),$(SW_MARKER))

SW_LONG := $(SW_KERNELS:%=%_long)
SW_TRACES := $(SW_KERNELS:%=$(BUILD)/golden/%.trace)
SW_LONG_TRACES := $(SW_LONG:%=$(BUILD)/golden/%.trace)
SW_PROG := $(basename $(notdir $(PROG)))

$(BUILD)/sw/%.elf: sw/%.c $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_LDFLAGS) -o $@ $(SW_COMMON) $< -lgcc

# Long build of the same source, for make rates
$(BUILD)/sw/%_long.elf: sw/%.c $(SW_COMMON) sw/lib.h sw/link.ld
	@mkdir -p $(@D)
	$(SW_CC) $(SW_CFLAGS) -DLK_LONG $(SW_LDFLAGS) -o $@ $(SW_COMMON) $< -lgcc

# The rate runs read the marker address from the ELF, so make must keep it
.PRECIOUS: $(BUILD)/sw/%_long.elf

$(BUILD)/sw/%.hex: $(BUILD)/sw/%.elf dv/scripts/golden.py
	$(SW_GOLDEN) hex $< $@

$(BUILD)/golden/%.trace: $(BUILD)/sw/%.elf dv/scripts/golden.py
	@mkdir -p $(@D)
	$(SW_GOLDEN) trace $< $@

.PHONY: sw sw-long spike sw-check

sw: $(SW_KERNELS:%=$(BUILD)/sw/%.hex) $(SW_TRACES)

sw-long: $(SW_LONG:%=$(BUILD)/sw/%.hex) $(SW_LONG_TRACES)

spike: $(BUILD)/sw/$(SW_PROG).hex $(BUILD)/golden/$(SW_PROG).trace
	@echo "golden trace: $(BUILD)/golden/$(SW_PROG).trace"
	@echo "memory image: $(BUILD)/sw/$(SW_PROG).hex"

sw-check: $(SW_TRACES) $(SW_LONG_TRACES)
	$(foreach kernel,$(SW_KERNELS),$(SW_GOLDEN) check $(BUILD)/golden/$(kernel).trace \
	  --min $(SW_MIN_INSTRUCTIONS) --max $(SW_MAX_INSTRUCTIONS) $(SW_CHECK_$(kernel)) \
	  --elf $(BUILD)/sw/$(kernel).elf --marker $(call sw_marker,$(kernel)) &&) true
	$(foreach kernel,$(SW_KERNELS),$(SW_GOLDEN) check $(BUILD)/golden/$(kernel)_long.trace \
	  --min $(SW_LONG_MIN_INSTRUCTIONS) --max $(SW_LONG_MAX_INSTRUCTIONS) $(SW_CHECK_$(kernel)) \
	  --elf $(BUILD)/sw/$(kernel)_long.elf --marker $(call sw_marker,$(kernel)) \
	  --after $(SW_RATE_MIN) &&) true
