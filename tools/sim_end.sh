#!/usr/bin/env bash
# =============================================================================
# sim_end.sh
# How a simulator run ended, from its status file
# =============================================================================

# Usage: tools/sim_end.sh STATUS_FILE
# Prints one word: pass for a run that reached $finish, check for a run
# ended by an $error, a failed assertion or a $fatal of the testbench, and
# other for anything else (a refused compile, a run cut short, a missing or
# unread file).
set -uo pipefail

file=$1
ended=$(sed -n 2p "$file" 2>/dev/null)
case ${ended%% *} in
  finish) echo pass ;;
  errors | fatal) echo check ;;
  *) echo other ;;
esac
