BUILD       ?= build
MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD)/model
MODELS      := die_op die_pipe

# MODEL_THREADS of 0 runs a model on every core.
RUMUR        ?= rumur
RUMUR_FLAGS  := --deadlock-detection off
MODEL_THREADS ?= 0
MODEL_CC     ?= cc
MODEL_CFLAGS := -O2 -mcx16

# Model-only switches that plant a race or drop a design rule. Each failing
# variant must give a counterexample, and COMPARE_BYPASS must still pass.
MODEL_FAILING_VARIANTS := \
  die_op:MODEL_OUT_OF_SERVICE \
  die_op:MODEL_TAINT \
  die_op:MODEL_INVALIDATE_ORDER \
  die_op:MODEL_CHECK_ALL \
  die_op:MODEL_SLOT_LIFETIME \
  die_op:MODEL_GROUP_NODE \
  die_op:MODEL_TAINT_DEADLINE \
  die_op:MODEL_ABANDON \
  die_pipe:SWEEP_YIELDS \
  die_pipe:QUEUE_PORT_ORDER \
  die_pipe:INVALIDATE_WINS \
  die_pipe:JOIN_BEFORE_CLOSE \
  die_pipe:READ_WAITS \
  die_pipe:GROUP_TAINT
MODEL_PASSING_VARIANTS := \
  die_pipe:COMPARE_BYPASS

.PHONY: model model-variants

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(@D)
	$(RUMUR) $(RUMUR_FLAGS) --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%.run: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.SECONDARY: $(MODELS:%=$(MODEL_BUILD)/%.c)

model: $(MODELS:%=$(MODEL_BUILD)/%.run)
	@for m in $(MODELS); do \
	  log=$(MODEL_BUILD)/$$m.log; \
	  start=$$(date +%s); \
	  ./$(MODEL_BUILD)/$$m.run > $$log 2>&1; rc=$$?; \
	  echo "$$m: $$(grep 'states,' $$log | tail -n 1 | sed 's/^[[:space:]]*//; s/\.$$//') ($$(( $$(date +%s) - start )) s wall)"; \
	  if [ $$rc -ne 0 ]; then \
	    grep -v 'states explored\|further liveness' $$log | tail -n 80; \
	    echo "$$m: FAILED, see $$log"; exit 1; \
	  fi; \
	done

# A failing variant runs on one thread, so its trace is a shortest one.
model-variants:
	@mkdir -p $(MODEL_BUILD)/variants
	@for v in $(MODEL_FAILING_VARIANTS) $(MODEL_PASSING_VARIANTS); do \
	  m=$${v%%:*}; sw=$${v#*:}; base=$(MODEL_BUILD)/variants/$${m}_$$sw; \
	  sed "s/^\(  $$sw: \)true;/\1false;/" $(MODEL_DIR)/$$m.m > $$base.m; \
	  grep -q "^  $$sw: false;" $$base.m || { echo "$$sw: switch not found in $$m.m"; exit 1; }; \
	  case " $(MODEL_PASSING_VARIANTS) " in *" $$v "*) threads=$(MODEL_THREADS); expect=pass;; *) threads=1; expect=fail;; esac; \
	  $(RUMUR) $(RUMUR_FLAGS) --threads $$threads --output $$base.c $$base.m || exit 1; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base.run $$base.c -lpthread || exit 1; \
	  ./$$base.run > $$base.log 2>&1; rc=$$?; \
	  message=$$(grep -A 2 'error trace' $$base.log | sed -n 3p | sed 's/^[[:space:]]*//'); \
	  if [ $$expect = fail ] && [ $$rc -ne 0 ] && [ -n "$$message" ]; then \
	    echo "$$m $$sw=false: fails as planted: $$message ($$(grep -c '^Rule' $$base.log) steps)"; \
	  elif [ $$expect = pass ] && [ $$rc -eq 0 ]; then \
	    echo "$$m $$sw=false: passes ($$(grep 'states,' $$base.log | tail -n 1 | sed 's/^[[:space:]]*//'))"; \
	  else \
	    echo "$$m $$sw=false: unexpected result, see $$base.log"; exit 1; \
	  fi; \
	done
