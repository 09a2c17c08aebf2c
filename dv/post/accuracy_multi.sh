#!/usr/bin/env bash
# usage: accuracy_multi.sh SEED OUT_DIR
exec bash "$(dirname "$0")/accuracy.sh" "$1" "$2" accuracy_multi
