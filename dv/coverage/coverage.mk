# COVERAGE
# Merges and checks what make test left in $(TEST_BUILD), and fails when that data is missing or stale.
.PHONY: coverage

# The gate's interaction bins are checked even when line coverage fails, so one run reports both.
coverage:
	python3 dv/coverage/check.py --data $(TEST_BUILD) --build $(BUILD)/coverage --no-run; status=$$?; \
	python3 dv/coverage/interactions.py --coverage --build $(TEST_BUILD)/top || status=1; \
	exit $$status
