# Line, branch and cover-point coverage, build products in build/cov

.PHONY: coverage

coverage:
	bash dv/coverage.sh
