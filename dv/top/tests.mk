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
  small:key_load \
  small:reset_mid_traffic \
  small:random_start \
  small:zeroize_traffic \
  small:regs \
  small:throughput_small \
  small:latency \
  small:alpha_jump \
  small_public:key_clear \
  large:basic_enc \
  large:basic_dec \
  large:roundtrip \
  large:chunk_any_byte \
  large:short_units \
  large:interleave \
  large:errors \
  large:latency \
  large:throughput_large_4k \
  large:throughput_large_512
