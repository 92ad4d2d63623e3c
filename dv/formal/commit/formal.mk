.PHONY: formal-commit
formal-commit:
	@rm -rf build/formal_commit
	@mkdir -p build/formal_commit
	cd dv/formal/commit && TMPDIR=/tmp sby -f --prefix ../../../build/formal_commit/commit commit.sby \
	  > ../../../build/formal_commit/sby.log 2>&1 \
	  || { tail -n 30 ../../../build/formal_commit/sby.log; exit 1; }
	@grep -E "DONE" build/formal_commit/sby.log

FORMAL_TARGETS += formal-commit
