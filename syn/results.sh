#!/usr/bin/env bash
set -u

folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  folders=(build/pnr/*/)
fi

status=0
printf "%-22s %-28s %8s %6s %10s %9s %9s %9s %9s %8s %5s  %s\n" \
  block parameters cells macros area_um2 setup_WC hold_WC setup_BC hold_BC unrouted drc result

for folder in "${folders[@]}"; do
  folder=${folder%/}
  block=$(basename "$folder")
  reports=$folder/reports/asap7/$block/base
  summary=$reports/timing_final.txt
  drc_report=$reports/5_route_drc.rpt
  route_log=$folder/logs/asap7/$block/base/5_2_route.log

  missing=""
  for file in "$summary" "$drc_report" "$route_log"; do
    [ -f "$file" ] || missing="$missing $file"
  done
  if [ -n "$missing" ]; then
    echo "$block: missing report:$missing"
    status=1
    continue
  fi

  # BLOCK PARAMETERS
  parameters=$(sed -n 's/^parameters //p' "$folder/src/revision.txt" 2>/dev/null)
  parameters=${parameters:-default}
  parameters=${parameters// /,}

  # ROUTER VIOLATIONS
  # The report lists one "violation type" line per violation, and the router's
  # last count in its log must agree with it.
  drc=$(grep -c "violation type" "$drc_report")
  drc_log=$(grep "Number of violations" "$route_log" | tail -n 1 | awk '{ print $NF }' | tr -d .)
  if [ -z "$drc_log" ] || [ "$drc_log" != "$drc" ]; then
    echo "$block: router log count '$drc_log' does not match $drc in $drc_report"
    status=1
    continue
  fi

  line=$(awk -v block="$block" -v parameters="$parameters" -v drc="$drc" '
    $1 == "corner" && NF == 10 {
      setup[$2] = $4; hold[$2] = $8; corners++
    }
    $1 == "instances" && NF == 5 { cells = $3; macros = $5 }
    $1 == "area_um2" && NF == 2 { area = $2 }
    $1 == "unrouted_nets" && NF == 2 { unrouted = $2 }
    END {
      if (corners != 2 || !("WC" in setup) || !("BC" in setup) || cells == "" ||
          area == "" || unrouted == "") {
        print "unparsed"
        exit
      }
      result = "met"
      if (setup["WC"] < 0 || hold["WC"] < 0 || setup["BC"] < 0 || hold["BC"] < 0 ||
          unrouted != 0 || drc != 0)
        result = "miss"
      printf "%-22s %-28s %8d %6d %10.1f %9.1f %9.1f %9.1f %9.1f %8d %5d  %s\n",
        block, parameters, cells, macros, area, setup["WC"], hold["WC"], setup["BC"],
        hold["BC"], unrouted, drc, result
    }' "$summary")

  if [ "$line" = "unparsed" ]; then
    echo "$block: $summary lacks a corner, cell, area or unrouted line"
    status=1
    continue
  fi
  echo "$line"
  case $line in
    *" miss") status=1 ;;
  esac
done

exit $status
