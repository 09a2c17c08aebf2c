#!/usr/bin/env bash
# usage: code_zoom.sh SEED OUT_DIR
set -uo pipefail

here=$(dirname "$0")
dump=$2/code_zoom.$1.dump
failed=0

bash "$here/zoom_long_range.sh" "$1" "$2" code_zoom || failed=1
if [[ ! -s $dump ]]; then
  echo "TEST FAILED"
  exit 1
fi

# echo times beyond 570 m alone, paired with the model as check_accuracy.py pairs them
python3 - "$dump" "$here/../numpy" <<'PYTHON' || failed=1
import sys

sys.path.insert(0, sys.argv[2])
import check_accuracy
import lrp_dump
import lrp_float_model

FAR16 = 570.0 * 2.0 / 0.299792458 * 256.0
compared = within = missing = 0
for point in lrp_dump.read(sys.argv[1]):
    zoom = point.zoom
    for ch in range(lrp_dump.RECEIVE):
        rec = point.records[ch]
        model = lrp_float_model.channel(point.counts[ch], point.residuals[ch], point.cfg, zoom.mask(ch),
                                        zoom.fine_shots, zoom.saturated(ch))
        design = [float(rec.slots[i][0]) for i in range(rec.echo_count)]
        model_times = [e.time16 for e in model.echoes]
        paired = {j: i for i, j in check_accuracy.match(model_times, design)}
        for j, time in enumerate(design):
            if time < FAR16:
                continue
            if j not in paired:
                missing += 1
                continue
            compared += 1
            if abs(time - model_times[paired[j]]) <= check_accuracy.TIME_LIMIT:
                within += 1
print(f"code_zoom: {compared} echoes beyond 570 m compared, {within} within 1/4 LSB, {missing} without a model echo")
if compared == 0 or within < check_accuracy.SHARE * compared:
    print("FAIL echoes beyond 570 m outside the bound")
    sys.exit(1)
PYTHON

if ((failed)); then
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
