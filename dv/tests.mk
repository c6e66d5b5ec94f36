# ============================================================================
# tests.mk : unit and top-level test targets
# ============================================================================

test-units:
	@echo "unit tests not wired yet"; exit 1

test-top:
	@echo "top tests not wired yet"; exit 1
