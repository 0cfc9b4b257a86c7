# COVERAGE
.PHONY: coverage

coverage:
	python3 dv/coverage/check.py --build $(BUILD)/coverage
