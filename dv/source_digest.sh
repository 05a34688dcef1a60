#!/usr/bin/env bash
set -euo pipefail
cd "${1:-$(dirname "$0")/..}"

# One digest over the names and contents of every file under rtl and dv. A
# results file carries it, so that a later step can tell whether the results
# still belong to the sources in front of it.
find rtl dv -type f -print0 | LC_ALL=C sort -z | xargs -0 sha1sum | sha1sum | cut -d' ' -f1
