# COVERAGE
.PHONY: coverage

# The interaction bins are checked even when line coverage fails, so one run reports both.
coverage:
	python3 dv/coverage/check.py --build $(BUILD)/coverage; status=$$?; \
	python3 dv/coverage/interactions.py --coverage --build $(BUILD)/coverage/top || status=1; \
	exit $$status
