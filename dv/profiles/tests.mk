# Profile tables against the code rules, the encoder model and their builder

TESTS += profiles

.PHONY: test-profiles
test-profiles:
	python3 dv/profiles/test_profiles.py
