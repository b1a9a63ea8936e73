# Top-level builds and tests run by make test
TOP_BUILDS := small large small_public
TOP_TESTS := \
  small:model_selftest \
  small:basic_enc \
  small:basic_dec \
  small:roundtrip \
  small:chunk_any_byte \
  small:first_beat_after_desc \
  small:new_io_after_carry \
  small:short_units \
  small:interleave \
  small:scopes \
  small:recommit_in_flight \
  small:errors \
  small:chunk_after_last \
  small:key_load \
  small:reset_mid_traffic \
  small:random_start \
  small:zeroize_traffic \
  small:regs \
  small:throughput_small \
  small:throughput_short_io \
  small:latency \
  small:latency_units \
  small:latency_shared \
  small:latency_after_short \
  small:egress_stall \
  small:alpha_jump \
  small:model_selftest_stealing \
  small:cts_units \
  small:cts_tails \
  small:cts_interleave \
  small:cts_roundtrip \
  small:cts_errors \
  small:cts_long_run \
  small:cts_throughput \
  small:cts_reset_held \
  small:bad_chunk_in_steal \
  small_public:key_clear \
  large:basic_enc \
  large:basic_dec \
  large:roundtrip \
  large:chunk_any_byte \
  large:short_units \
  large:interleave \
  large:errors \
  large:chunk_after_last \
  large:latency \
  large:latency_units \
  large:latency_shared \
  large:latency_after_short \
  large:egress_stall \
  large:throughput_large_4k \
  large:throughput_large_512 \
  large:throughput_short_io \
  large:cts_units \
  large:cts_tails \
  large:cts_interleave \
  large:cts_roundtrip \
  large:cts_errors \
  large:cts_long_run \
  large:cts_throughput
TOP_TESTS += \
  small:zeroize_in_flight \
  small:zeroize_reload_traffic \
  small:ns_toggle_traffic \
  small:commands_beside_traffic \
  small:loads_in_flight \
  small:soak_1 \
  small:soak_2 \
  small:soak_3 \
  large:zeroize_in_flight \
  large:zeroize_reload_traffic \
  large:ns_toggle_traffic \
  large:commands_beside_traffic \
  large:soak_1 \
  large:soak_2
TOP_TESTS += \
  small:first_cycle_after_reset \
  large:first_cycle_after_reset \
  large:reset_mid_traffic \
  large:first_beat_after_desc
TOP_TESTS += \
  small:select_readback \
  small:status_polling \
  small:desc_meets_command \
  small:tweak_rate \
  small:zeroize_short_units \
  small:cts_stall_release \
  small:cts_header_stall \
  large:select_readback \
  large:status_polling \
  large:desc_meets_command \
  large:tweak_rate \
  large:zeroize_short_units \
  large:cts_stall_release \
  large:cts_header_stall \
  large:regs \
  large:scopes \
  large:recommit_in_flight \
  large:key_load \
  large:zeroize_traffic \
  large:loads_in_flight \
  large:alpha_jump \
  large:new_io_after_carry \
  large:random_start \
  large:cts_reset_held
TOP_TESTS += \
  small:cts_key_contention \
  large:cts_key_contention
# The large build's key_commands_meet takes about 8 minutes without coverage, too close to
# the 10-minute limit of a coverage run, so it runs by hand.
TOP_TESTS += \
  small:key_commands_meet \
  small:key_commands_kek \
  large:key_commands_kek

# Longer random runs on more seeds: make soak SOAK_SEEDS="1 2 3" SOAK_CYCLES=2000000.
# SOAK_ARGS=+tails=0 keeps every unit a whole number of blocks.
SOAK_SEEDS ?= 11 12 13 14 15 16 17 18
SOAK_CYCLES ?= 2000000
SOAK_BUILDS ?= small large
SOAK_ARGS ?=
.PHONY: soak
soak: $(addprefix $(BUILD)/top_,$(addsuffix /Vtb,$(SOAK_BUILDS)))
	@mkdir -p $(BUILD)/logs; status=0; \
	for b in $(SOAK_BUILDS); do for s in $(SOAK_SEEDS); do \
	  log=$(BUILD)/logs/soak-$$b-$$s.log; \
	  if $(BUILD)/top_$$b/Vtb +test=soak +seed=$$s +cycles=$(SOAK_CYCLES) $(SOAK_ARGS) \
	      +verilator+seed+$$s +verilator+rand+reset+2 > $$log 2>&1; then \
	    echo "PASS soak $$b seed $$s"; \
	  else \
	    echo "FAIL soak $$b seed $$s (log $$log)"; tail -3 $$log; status=1; \
	  fi; \
	done; done; exit $$status
