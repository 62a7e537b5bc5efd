# Protocol models, checked with rumur outside CI

MODEL_BUILD := build/model
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_TIMEOUT := 3600
MODEL_THREADS := 3

# Each run is one model file with some of its constants changed.
# MODEL_SRC_<run> names the file and MODEL_SET_<run> the changes.
MODEL_RUNS := msg_agents msg_credit msg_lines msg_lines_unique msg_lines_atomic \
              msg_lines_clean msg_lines_write msg_resend msg_lines_resend \
              msg_resend_wait msg_resend_acked msg_resend_stray \
              msg_agents_table msg_lines_table dirpipe_trackers dirpipe_ways \
              sync_unit sync_window reduce_lines

# covers that only the retry runs reach
MODEL_RETRY_COVERS := read-class request retried|writeback-class request retried|\
  credited request sent|read credit granted|writeback credit granted

# covers that only the line block runs reach
MODEL_TABLE_COVERS := tracker freed before its CompAck|line blocks all taken|\
  CompAck reached a line block before its tracker retired|\
  CompAck releases a line with every tracker free

# covers that need a third attempt, a dropped answer or a stray answer
MODEL_WAIT_COVERS := timeout waits for a held answer|timeout waits for an answer in flight
MODEL_LOSS_COVERS := snoop answer dropped|snoop data taken without beat 0|\
  job settled at the last timeout|lost snoop poisons the line|\
  CompAck showed the forward served|non-coherent read returns poison|\
  atomic on a lost recall executes nothing
MODEL_STRAY_COVERS := answer from an agent the job did not snoop

# covers that need a resent snoop
MODEL_RESEND_COVERS := snoop resent|late answer dropped|repeated forward found a shared copy|\
  $(MODEL_WAIT_COVERS)|$(MODEL_LOSS_COVERS)|$(MODEL_STRAY_COVERS)

# One line, every opcode. Requests wait at ingress instead of being
# retried, and msg_credit checks the retry protocol on its own.
MODEL_SRC_msg_agents := model/lhn_msg.m
MODEL_SET_msg_agents := RETRY=0
MODEL_UNHIT_msg_agents := $(MODEL_RETRY_COVERS)|$(MODEL_TABLE_COVERS)|$(MODEL_RESEND_COVERS)

MODEL_SRC_msg_credit := model/lhn_msg.m
MODEL_SET_msg_credit := USE_CLEAN_UNIQUE=0 USE_READ_NOSNP=0 USE_WRITE_NOSNP=0
MODEL_UNHIT_msg_credit := clean-unique upgrade|clean-unique served as read-unique|\
  non-coherent read recalls the owner|$(MODEL_RESEND_COVERS)|$(MODEL_TABLE_COVERS)

# Two lines share two trackers, so one line waits or is retried while the
# other is served. Each agent has one request outstanding.
MODEL_LINES := LINE_COUNT=2 TRACKER_COUNT=2 REQUEST_LIMIT=2 AGENT_REQUEST_LIMIT=1 DRAIN_CHECK=0
MODEL_LINES_FEW := $(MODEL_LINES) USE_CLEAN_UNIQUE=0 USE_WRITE_NOSNP=0 SILENT_DROP=0
MODEL_LINES_SHARED := $(MODEL_LINES_FEW) USE_READ_UNIQUE=0 USE_READ_NOSNP=0 USE_ATOMIC=0

MODEL_SRC_msg_lines := model/lhn_msg.m
MODEL_SET_msg_lines := $(MODEL_LINES_SHARED)
MODEL_UNHIT_lines := forward-unique|unique invalidates sharers|\
  atomic hits the line cache|line cache flushed|clean-unique upgrade|\
  clean-unique served as read-unique|evict of an absent agent|\
  non-coherent read recalls the owner|recall met a waiting writeback|\
  $(MODEL_RESEND_COVERS)
MODEL_UNHIT_msg_lines := $(MODEL_UNHIT_lines)|$(MODEL_TABLE_COVERS)

MODEL_SRC_msg_lines_unique := model/lhn_msg.m
MODEL_SET_msg_lines_unique := $(MODEL_LINES_FEW) USE_READ_NOSNP=0 USE_ATOMIC=0 RETRY=0
MODEL_UNHIT_msg_lines_unique := atomic hits the line cache|line cache flushed|\
  clean-unique upgrade|clean-unique served as read-unique|\
  non-coherent read recalls the owner|recall met a waiting writeback|\
  $(MODEL_RETRY_COVERS)|$(MODEL_RESEND_COVERS)|$(MODEL_TABLE_COVERS)

MODEL_SRC_msg_lines_atomic := model/lhn_msg.m
MODEL_SET_msg_lines_atomic := $(MODEL_LINES_FEW) USE_READ_UNIQUE=0 USE_READ_NOSNP=0 RETRY=0
MODEL_UNHIT_msg_lines_atomic := forward-unique|unique invalidates sharers|\
  clean-unique upgrade|clean-unique served as read-unique|\
  non-coherent read recalls the owner|\
  $(MODEL_RETRY_COVERS)|$(MODEL_RESEND_COVERS)|$(MODEL_TABLE_COVERS)

MODEL_SRC_msg_lines_clean := model/lhn_msg.m
MODEL_SET_msg_lines_clean := $(MODEL_LINES) USE_READ_UNIQUE=0 USE_READ_NOSNP=0 \
                             USE_WRITE_NOSNP=0 USE_ATOMIC=0 RETRY=0
MODEL_UNHIT_msg_lines_clean := atomic hits the line cache|line cache flushed|\
  non-coherent read recalls the owner|recall met a waiting writeback|\
  $(MODEL_RETRY_COVERS)|$(MODEL_RESEND_COVERS)|$(MODEL_TABLE_COVERS)

MODEL_SRC_msg_lines_write := model/lhn_msg.m
MODEL_SET_msg_lines_write := $(MODEL_LINES) SILENT_DROP=0 USE_READ_UNIQUE=0 \
                             USE_CLEAN_UNIQUE=0 USE_READ_NOSNP=0 USE_ATOMIC=0 RETRY=0
MODEL_UNHIT_msg_lines_write := forward-unique|unique invalidates sharers|\
  atomic hits the line cache|line cache flushed|clean-unique upgrade|\
  clean-unique served as read-unique|non-coherent read recalls the owner|\
  $(MODEL_RETRY_COVERS)|$(MODEL_RESEND_COVERS)|$(MODEL_TABLE_COVERS)

MODEL_SRC_msg_resend := model/lhn_msg.m
MODEL_SET_msg_resend := AGENT_COUNT=2 ATTEMPT_COUNT=2 REQUEST_LIMIT=2
MODEL_UNHIT_msg_resend := writeback-class request retried|writeback credit granted|\
  $(MODEL_TABLE_COVERS)|$(MODEL_WAIT_COVERS)|$(MODEL_LOSS_COVERS)|$(MODEL_STRAY_COVERS)

# A job waits at a timeout only from its third attempt on. The retry
# protocol and WriteNoSnp are left to msg_resend.
MODEL_SRC_msg_resend_wait := model/lhn_msg.m
MODEL_SET_msg_resend_wait := AGENT_COUNT=2 ATTEMPT_COUNT=3 REQUEST_LIMIT=2 RETRY=0 USE_WRITE_NOSNP=0
MODEL_UNHIT_msg_resend_wait := $(MODEL_RETRY_COVERS)|$(MODEL_TABLE_COVERS)|\
  $(MODEL_LOSS_COVERS)|$(MODEL_STRAY_COVERS)

# One snoop answer or first data beat dropped for parity, the base of the runs and
# variants below
MODEL_SRC_msg_resend_loss := model/lhn_msg.m
MODEL_SET_msg_resend_loss := $(MODEL_SET_msg_resend) LOSS_LIMIT=1
MODEL_UNHIT_msg_resend_loss := writeback-class request retried|writeback credit granted|\
  $(MODEL_TABLE_COVERS)|$(MODEL_WAIT_COVERS)|$(MODEL_STRAY_COVERS)

# msg_resend_loss with the forward's line and CompAck in before the last
# timeout, as the specification asks
MODEL_SRC_msg_resend_acked := model/lhn_msg.m
MODEL_SET_msg_resend_acked := $(MODEL_SET_msg_resend_loss) ACK_BEFORE_TIMEOUT=1
MODEL_UNHIT_msg_resend_acked := $(MODEL_UNHIT_msg_resend_loss)

# One answer from an agent that the job did not snoop
MODEL_SRC_msg_resend_stray := model/lhn_msg.m
MODEL_SET_msg_resend_stray := $(MODEL_SET_msg_resend) STRAY_LIMIT=1
MODEL_UNHIT_msg_resend_stray := writeback-class request retried|writeback credit granted|\
  $(MODEL_TABLE_COVERS)|$(MODEL_WAIT_COVERS)|$(MODEL_LOSS_COVERS)

MODEL_SRC_msg_lines_resend := model/lhn_msg.m
MODEL_SET_msg_lines_resend := $(MODEL_LINES_FEW) AGENT_COUNT=2 ATTEMPT_COUNT=2 \
                              USE_READ_NOSNP=0 USE_ATOMIC=0 RETRY=0
MODEL_UNHIT_msg_lines_resend := atomic hits the line cache|line cache flushed|\
  clean-unique upgrade|clean-unique served as read-unique|\
  non-coherent read recalls the owner|recall met a waiting writeback|\
  $(MODEL_RETRY_COVERS)|$(MODEL_TABLE_COVERS)|$(MODEL_WAIT_COVERS)|\
  $(MODEL_LOSS_COVERS)|$(MODEL_STRAY_COVERS)

# With line blocks the tracker frees before its CompAck, and the line block
# holds the line. One line block for two lines fills the table.
MODEL_SRC_msg_agents_table := model/lhn_msg.m
MODEL_SET_msg_agents_table := RETRY=0 COMPACK_TABLE=1
MODEL_UNHIT_msg_agents_table := line blocks all taken|$(MODEL_RETRY_COVERS)|$(MODEL_RESEND_COVERS)

MODEL_SRC_msg_lines_table := model/lhn_msg.m
MODEL_SET_msg_lines_table := $(MODEL_LINES_SHARED) COMPACK_TABLE=1
MODEL_UNHIT_msg_lines_table := $(MODEL_UNHIT_lines)

MODEL_SRC_dirpipe_trackers := model/lhn_dirpipe.m
MODEL_SET_dirpipe_trackers :=
MODEL_UNHIT_dirpipe_trackers := pLRU way busy, other way taken

MODEL_SRC_dirpipe_ways := model/lhn_dirpipe.m
MODEL_SET_dirpipe_ways := WAY_COUNT=2 TAG_COUNT=3 TRACKER_COUNT=2
MODEL_UNHIT_dirpipe_ways := busy-ways replay|busy replay caught a free in flight

# The rows of a free lock with waiters need a plain store and have no cover.
# sync_unit runs without the quarantine window, whose liveness proof does not
# finish at this size, and sync_window checks the window with one entry.
MODEL_WINDOW_COVERS := park on the mask from before a quarantine removed|\
  park behind a holder on the mask from before its quarantine poisoned|\
  request of a quarantined agent executes on the mask from before

MODEL_SRC_sync_unit := model/lhn_sync.m
MODEL_SET_sync_unit := QUARANTINE_LAG=0
MODEL_UNHIT_sync_unit := $(MODEL_WINDOW_COVERS)

MODEL_SRC_sync_window := model/lhn_sync.m
MODEL_SET_sync_window := ENTRY_COUNT=1 N_HIGH=2
MODEL_UNHIT_sync_window := barrier completion wakes two waiters

# Reductions at two agents, two lines, one line cache slot and two trackers.
# Every cover is reached.
MODEL_SRC_reduce_lines := model/lhn_reduce.m
MODEL_SET_reduce_lines :=
MODEL_UNHIT_reduce_lines :=

# Each variant brings back one rule that a fix replaced and must fail with
# the message given in MODEL_FAIL_<variant>.
MODEL_VARIANTS := unfixed_writeback_snoop unfixed_forward_ack \
                  unfixed_nocopy_wait unfixed_forward_repeat unfixed_owner_hold \
                  unfixed_lost_snoop unfixed_forward_serve unfixed_stray_answer \
                  unfixed_settle_wait unbounded_forward_line \
                  unfixed_victim_carry partial_victim_carry \
                  unfixed_full_replay unfixed_replay_wake \
                  unblocked_compack_table unfixed_compack_id \
                  unfixed_sync_lookup unfixed_holder_quarantine \
                  unfixed_quarantine_cover \
                  unfixed_reduce_victim_left unfixed_reduce_victim_absent \
                  unfixed_reduce_poison_pin

MODEL_SRC_unfixed_writeback_snoop := model/lhn_msg.m
MODEL_SET_unfixed_writeback_snoop := FIX_WRITEBACK_SNOOP=0
MODEL_FAIL_unfixed_writeback_snoop := stale data

MODEL_SRC_unfixed_forward_ack := model/lhn_msg.m
MODEL_SET_unfixed_forward_ack := FIX_FORWARD_ACK=0
MODEL_FAIL_unfixed_forward_ack := stale data

MODEL_SRC_unfixed_nocopy_wait := model/lhn_msg.m
MODEL_SET_unfixed_nocopy_wait := $(MODEL_SET_msg_resend) FIX_NOCOPY_WAIT=0
MODEL_FAIL_unfixed_nocopy_wait := second response in flight for one request

MODEL_SRC_unfixed_forward_repeat := model/lhn_msg.m
MODEL_SET_unfixed_forward_repeat := $(MODEL_SET_msg_resend) FIX_FORWARD_REPEAT=0
MODEL_FAIL_unfixed_forward_repeat := second response in flight for one request

MODEL_SRC_unfixed_owner_hold := model/lhn_msg.m
MODEL_SET_unfixed_owner_hold := $(MODEL_SET_msg_resend) FIX_OWNER_HOLD=0
MODEL_FAIL_unfixed_owner_hold := snoop overtook the data at the requester

MODEL_SRC_unfixed_lost_snoop := model/lhn_msg.m
MODEL_SET_unfixed_lost_snoop := $(MODEL_SET_msg_resend_loss) FIX_LOST_SNOOP=0
MODEL_FAIL_unfixed_lost_snoop := stale data

MODEL_SRC_unfixed_forward_serve := model/lhn_msg.m
MODEL_SET_unfixed_forward_serve := $(MODEL_SET_msg_resend_acked) FIX_FORWARD_SERVE=0
MODEL_FAIL_unfixed_forward_serve := unexpected data

# The forward's line to the requester and its CompAck slower than the last
# timeout, which the specification rules out
MODEL_SRC_unbounded_forward_line := model/lhn_msg.m
MODEL_SET_unbounded_forward_line := $(MODEL_SET_msg_resend_loss)
MODEL_FAIL_unbounded_forward_line := second response in flight for one request

MODEL_SRC_unfixed_stray_answer := model/lhn_msg.m
MODEL_SET_unfixed_stray_answer := $(MODEL_SET_msg_resend_stray) FIX_STRAY_ANSWER=0
MODEL_FAIL_unfixed_stray_answer := second response in flight for one request

MODEL_SRC_unfixed_settle_wait := model/lhn_msg.m
MODEL_SET_unfixed_settle_wait := $(MODEL_SET_msg_resend_wait) FIX_SETTLE_WAIT=0
MODEL_FAIL_unfixed_settle_wait := snoop overtook the data at the requester

MODEL_SRC_unblocked_compack_table := model/lhn_msg.m
MODEL_SET_unblocked_compack_table := COMPACK_TABLE=1 LINE_BLOCK=0
MODEL_FAIL_unblocked_compack_table := snoop overtook the data at the requester

MODEL_SRC_unfixed_compack_id := model/lhn_msg.m
MODEL_SET_unfixed_compack_id := $(MODEL_SET_msg_lines_table) FIX_COMPACK_ID=0
MODEL_FAIL_unfixed_compack_id := CompAck matches more than one waiter

MODEL_SRC_unfixed_victim_carry := model/lhn_dirpipe.m
MODEL_SET_unfixed_victim_carry := VICTIM_CARRY=0
MODEL_FAIL_unfixed_victim_carry := lookup missed its line in the victim buffer

MODEL_SRC_partial_victim_carry := model/lhn_dirpipe.m
MODEL_SET_partial_victim_carry := VICTIM_CARRY=1 TAG_COUNT=3
MODEL_FAIL_partial_victim_carry := lookup missed its line in the victim buffer

MODEL_SRC_unfixed_full_replay := model/lhn_dirpipe.m
MODEL_SET_unfixed_full_replay := FIX_FULL_REPLAY=0
MODEL_FAIL_unfixed_full_replay := deadlock

MODEL_SRC_unfixed_replay_wake := model/lhn_dirpipe.m
MODEL_SET_unfixed_replay_wake := FIX_REPLAY_WAKE=0
MODEL_FAIL_unfixed_replay_wake := deadlock

MODEL_SRC_unfixed_sync_lookup := model/lhn_sync.m
MODEL_SET_unfixed_sync_lookup := FIX_LOOKUP=0 QUARANTINE_LAG=0
MODEL_FAIL_unfixed_sync_lookup := barrier completion leaves a waiter parked

MODEL_SRC_unfixed_holder_quarantine := model/lhn_sync.m
MODEL_SET_unfixed_holder_quarantine := FIX_HOLDER=0 QUARANTINE_LAG=0
MODEL_FAIL_unfixed_holder_quarantine := lock waiter parked behind a holder that will release

MODEL_SRC_unfixed_quarantine_cover := model/lhn_sync.m
MODEL_SET_unfixed_quarantine_cover := FIX_QUARANTINE_COVER=0
MODEL_FAIL_unfixed_quarantine_cover := lock waiter parked behind a holder that will release

MODEL_SRC_unfixed_reduce_victim_left := model/lhn_reduce.m
MODEL_SET_unfixed_reduce_victim_left := FIX_VICTIM_LEFT=0
MODEL_FAIL_unfixed_reduce_victim_left := operand overwrote a victim in the buffer

MODEL_SRC_unfixed_reduce_victim_absent := model/lhn_reduce.m
MODEL_SET_unfixed_reduce_victim_absent := FIX_VICTIM_ABSENT=0
MODEL_FAIL_unfixed_reduce_victim_absent := pinned line left the line cache

MODEL_SRC_unfixed_reduce_poison_pin := model/lhn_reduce.m
MODEL_SET_unfixed_reduce_poison_pin := FIX_POISON_PIN=0
MODEL_FAIL_unfixed_reduce_poison_pin := no pinned line leaves the line cache

.PHONY: model model-variants $(addprefix model-run-,$(MODEL_RUNS)) \
        $(addprefix model-variant-,$(MODEL_VARIANTS))

model: $(addprefix model-run-,$(MODEL_RUNS))

model-variants: $(addprefix model-variant-,$(MODEL_VARIANTS))

$(MODEL_BUILD):
	mkdir -p $@

# rumur comes from the Debian archive
.PHONY: model-tool
model-tool:
	@command -v $(firstword $(RUMUR)) >/dev/null 2>&1 || \
	  { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur >/dev/null; }
	@command -v $(firstword $(RUMUR)) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found"; exit 1; }

# constants changed by sed on their declaration lines
model_set = $(foreach kv,$(1),-e 's/^  $(word 1,$(subst =, ,$(kv))): .*;/  $(word 1,$(subst =, ,$(kv))): $(word 2,$(subst =, ,$(kv)));/')

MODEL_ALL := $(addprefix $(MODEL_BUILD)/,$(MODEL_RUNS) $(MODEL_VARIANTS))
MODEL_LIVE := $(addprefix $(MODEL_BUILD)/,$(addsuffix .live,$(MODEL_RUNS)))

.SECONDEXPANSION:
$(addsuffix .m,$(MODEL_ALL)): $(MODEL_BUILD)/%.m: $$(MODEL_SRC_$$*) model/model.mk | $(MODEL_BUILD)
	sed -e '' $(call model_set,$(MODEL_SET_$*)) $< > $@
	@for kv in $(MODEL_SET_$*); do \
	  grep -q "^  $${kv%%=*}: $${kv#*=};" $@ || { echo "model $*: no constant $${kv%%=*}"; exit 1; }; \
	done

# The checker tries liveness only when it has found no other error, and an
# unhit cover counts as one. Each run is therefore checked a second time
# with every cover statement deleted, and that pass must prove liveness.
$(addsuffix .m,$(MODEL_LIVE)): %.live.m: %.m
	sed '/^ *cover "[^"]*" true;$$/d' $< > $@
	@! grep -n 'cover "' $@ || { echo "model $(notdir $*): cover left in $@"; exit 1; }

# Variants run on one thread, so that the search and its trace repeat.
$(addsuffix .c,$(MODEL_ALL) $(MODEL_LIVE)): %.c: %.m | model-tool
	$(RUMUR) --threads $(if $(filter $(notdir $*),$(MODEL_VARIANTS)),1,$(MODEL_THREADS)) --output $@ $<

$(addsuffix .bin,$(MODEL_ALL) $(MODEL_LIVE)): %.bin: %.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run passes only if the checker finishes in time and its only errors are
# exactly the covers listed in MODEL_UNHIT_<run>, which that size cannot reach,
# and if the pass without covers then proves liveness with no error.
$(addprefix model-run-,$(MODEL_RUNS)): model-run-%: $(MODEL_BUILD)/%.bin $(MODEL_BUILD)/%.live.bin
	@log=$(MODEL_BUILD)/$*.log; start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then \
	  echo "model $*: did not finish in $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $$log); \
	errors=$$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found.*/\1/p' $$log); \
	printf '%s\n' '$(MODEL_UNHIT_$*)' | tr '|' '\n' | sed 's/^ *//; s/ *$$//; /^$$/d' > $$log.allowed; \
	sed -n 's/^[[:space:]]*cover "\(.*\)" not hit$$/\1/p' $$log > $$log.unhit; \
	count=$$(wc -l < $$log.unhit); \
	extra=$$(grep -v -x -F -f $$log.allowed $$log.unhit); \
	missing=$$(grep -v -x -F -f $$log.unhit $$log.allowed); \
	if [ -n "$$missing" ]; then echo "model $*: listed as unhit but hit: $$missing"; fi; \
	if [ -z "$$states" ] || grep -q "error trace" $$log || [ -n "$$extra" ] || [ -n "$$missing" ] || \
	   { [ -n "$$errors" ] && [ "$$errors" -ne "$$count" ]; } || \
	   { [ -z "$$errors" ] && ! grep -q "No error found" $$log; }; then \
	  echo "model $*: failed after $$seconds s, see $$log"; \
	  grep -v "states explored" $$log | grep -i -m 5 "failed\|deadlock\|liveness\|not hit"; \
	  exit 1; \
	fi; \
	live=$(MODEL_BUILD)/$*.live.log; start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$*.live.bin > $$live 2>&1; rc=$$?; \
	live_seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then \
	  echo "model $*: liveness pass did not finish in $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	live_states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $$live); \
	if [ $$rc -ne 0 ] || ! grep -q "trying to prove remaining liveness constraints" $$live || \
	   ! grep -q "No error found" $$live; then \
	  echo "model $*: liveness pass failed after $$live_seconds s, see $$live"; \
	  grep -v "states explored" $$live | grep -i -m 5 "failed\|deadlock\|violated\|liveness"; \
	  exit 1; \
	fi; \
	echo "model $*: passed, $$states states in $$seconds s, liveness proved on $$live_states states in $$live_seconds s"

# A variant passes only if the checker reports the expected failure.
$(addprefix model-variant-,$(MODEL_VARIANTS)): model-variant-%: $(MODEL_BUILD)/%.bin
	@log=$(MODEL_BUILD)/$*.log; start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then \
	  echo "model $*: did not finish in $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$rc -eq 0 ] || ! grep -q "$(MODEL_FAIL_$*)" $$log; then \
	  echo "model $*: expected \"$(MODEL_FAIL_$*)\", see $$log"; exit 1; \
	fi; \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $$log); \
	echo "model $*: fails as expected ($(MODEL_FAIL_$*)) after $$states states in $$seconds s, trace in $$log"
