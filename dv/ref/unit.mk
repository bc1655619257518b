# Reference checker self-test (Python only)
UNIT_TESTS += test-ref

.PHONY: test-ref
test-ref:
	$(PYTHON) dv/ref/test_ref.py
