#!/usr/bin/env bash
# Shipped builds that lint and elaboration check, one a line: name, KRL_CFG define (- for
# none), file list and top. Every build of syn/builds.list is one of krl_top.
set -euo pipefail
cd "$(dirname "$0")/.."
grep -vE '^\s*(#|$)' syn/builds.list | sed 's|$| rtl/krl.f krl_top|'
echo "smp - rtl/krl_smp.f krl_smp_top"
