# Coverage and build options of the testbench scripts
# Sourced after $root is set. With MDP_COVERAGE=1 the build gets line, branch
# and cover-property points and a folder of its own (the suffix), and every
# run writes its points into build/coverage/, named after the test.
coverage_suffix=
coverage_build=()
coverage_run=()
if [ "${MDP_COVERAGE:-0}" = 1 ]; then
  coverage_suffix=_coverage
  coverage_build=(--coverage-line --coverage-user)
  mkdir -p "$root/build/coverage"
  coverage_run=("+verilator+coverage+file+$root/build/coverage/${MDP_TEST_NAME:-run}.$$.dat")
fi

# Optimize a C++ testbench build at -O2 apart from the model's cold code
# (construction, coverage registration, the first settle), which runs once
cxx_options=(-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2")

# Compile the Verilator runtime once for every build with the same flags
export OBJCACHE="$root/dv/scripts/runtime_cache.sh"
