# Top-level builds and tests run by make test
TOP_BUILDS := small large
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
  small:key_load \
  small:reset_mid_traffic \
  small:random_start \
  small:zeroize_traffic \
  small:regs \
  small:throughput_small \
  small:latency \
  small:alpha_jump \
  small:model_selftest_stealing \
  small:cts_units \
  small:cts_tails \
  small:cts_interleave \
  small:cts_roundtrip \
  small:cts_errors \
  small:cts_long_run \
  small:cts_throughput \
  large:basic_enc \
  large:basic_dec \
  large:roundtrip \
  large:chunk_any_byte \
  large:short_units \
  large:interleave \
  large:errors \
  large:latency \
  large:throughput_large_4k \
  large:throughput_large_512 \
  large:cts_units \
  large:cts_tails \
  large:cts_interleave \
  large:cts_roundtrip \
  large:cts_errors \
  large:cts_long_run \
  large:cts_throughput
