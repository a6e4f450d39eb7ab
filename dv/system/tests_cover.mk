# Submission rings that wrap, and rank protocol errors that the host must not log
TESTS += sys_ring_wrap
sys_ring_wrap_DEPS := $(SYS_TB)
sys_ring_wrap_CMD := $(call sys_run,sys_ring_wrap,90)

TESTS += sys_err_protocol
sys_err_protocol_DEPS := $(SYS_TB)
sys_err_protocol_CMD := $(call sys_run,sys_err_protocol,91)

# Timeouts stepped across the round trip of one-chunk bags, for an abort that meets a last chunk
TESTS += sys_abort_last_chunk
sys_abort_last_chunk_DEPS := $(SYS_TB)
sys_abort_last_chunk_CMD := $(call sys_run,sys_abort_last_chunk,92)
