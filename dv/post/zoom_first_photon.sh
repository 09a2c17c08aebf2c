#!/usr/bin/env bash
# usage: zoom_first_photon.sh SEED OUT_DIR
exec bash "$(dirname "$0")/zoom_long_range.sh" "$1" "$2" zoom_first_photon --lanes
