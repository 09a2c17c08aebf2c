#!/usr/bin/env bash
# usage: code_accuracy.sh SEED OUT_DIR
exec bash "$(dirname "$0")/accuracy.sh" "$1" "$2" code_accuracy
