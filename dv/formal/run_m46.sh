#!/usr/bin/env bash
# =============================================================================
# run_m46.sh : equivalence proof run of planted fault m46
# =============================================================================
#
# Usage: dv/formal/run_m46.sh [OUTDIR]
# The mutant run passes only the output folder, so the fault is named here.

exec bash "$(dirname "$0")/run_equiv.sh" m46 "$@"
