#!/bin/bash
# Equivalence check unit by unit
#
# Usage: eq_units.sh TOP NETLIST BUILDDIR UNIT..
#
# The make function eq_units passes the sources, libraries and budgets in
# the environment.

set -u

top=$1
netlist=$2
build=$3
shift 3
units="$*"

: "${EQ_FILES:?}" "${EQ_LIBS:?}" "${EQ_MACRO_LIBS:=}"
: "${EQ_GOLDEN_X:=free}" "${EQ_THREADS:=1}" "${EQ_JOBS:=3}" "${EQ_WALL_S:=1800}" "${EQ_ONLY:=}"
tools=$(cd "$(dirname "$0")" && pwd)

# Quote a list for the job file
yaml_list() {
    local first=1 word
    printf "["
    for word in "$@"; do
        if [ $first -eq 0 ]; then
            printf ", "
        fi
        printf "'%s'" "$word"
        first=0
    done
    printf "]"
}

# Expand a file list argument as the make functions do
list_args() {
    local word
    for word in $EQ_FILES; do
        case $word in
            *.f) printf -- "-f %s " "$word" ;;
            *) printf -- "%s " "$word" ;;
        esac
    done
}

# Check one unit in its own folder, and write its line of the summary there
check_unit() {
    local unit=$1 dir=$build/$1 boxes="" other open cells xreads result seconds verdict start
    rm -rf "$dir"
    mkdir -p "$dir/in"

    # Write the reference with the other units boxed
    for other in $units; do
        if [ "$other" != "$unit" ]; then
            boxes="$boxes --blackbox $other"
        fi
    done
    if ! $SYNTH ref --top "$top" $(for lib in $EQ_MACRO_LIBS; do printf -- "--lib %s " "$lib"; done) \
            $boxes --findings "$dir/in/ref_findings.txt" -o "$dir/in/ref.v" \
            $(list_args) > "$dir/ref.log" 2>&1; then
        tail -n 20 "$dir/ref.log"
        printf "%-16s %8s %4s %6s %8s  %s\n" "$unit" - - 4 0 "reference refused" > "$dir/verdict.txt"
        return
    fi
    touch "$dir/in/ref.v.boxes"
    xreads=$(grep -c "^x " "$dir/in/ref_findings.txt")

    # Cut the netlist to the same units
    open=$unit
    if [ "$unit" = glue ]; then
        open=-
    fi
    if ! python3 "$tools/eq_unit.py" "$netlist" --open "$open" --units $units \
            -o "$dir/in/net.v" > "$dir/cut.log" 2>&1; then
        cat "$dir/cut.log"
        printf "%-16s %8s %4s %6s %8s  %s\n" "$unit" - "$xreads" 3 0 "netlist cut failed" > "$dir/verdict.txt"
        return
    fi
    cells=$(sed -n 's/^eq_unit: cells [0-9]*, \([0-9]*\) of them.*/\1/p' "$dir/cut.log")
    if [ "$unit" = glue ]; then
        cells=$(sed -n 's/^eq_unit: cells \([0-9]*\),.*/\1/p' "$dir/cut.log")
    fi

    # Write the job
    {
        echo "input_paths:"
        echo "  - ['in/ref.v', 'in/ref.v.boxes']"
        echo "  - ['in/net.v', 'in/ref.v.boxes']"
        echo "verilog_design1_top: '$top'"
        echo "verilog_design2_top: '$top'"
        echo "liberty_files: $(yaml_list $EQ_LIBS $EQ_MACRO_LIBS)"
        echo "mode: replace"
        echo "golden_x: $EQ_GOLDEN_X"
        echo "coarse_cells: true"
        echo "clock: ['clk']"
        echo "threads: $EQ_THREADS"
        echo "budget_wall_s: $EQ_WALL_S"
        echo "report_json: report.json"
        echo "log_file: eqcheck.log"
    } > "$dir/job.yaml"

    # Run the checker in the job's own folder
    #
    # eqcheck refuses inputs in its working folder and paths through links,
    # so the inputs were copied to in/ below it.
    echo "eq_units: $unit, $cells cells, started $(date -u +%H:%M:%S)"
    start=$(date +%s)
    (cd "$dir" && $EQUIV --config job.yaml > run.log 2>&1)
    result=$?
    seconds=$(( $(date +%s) - start ))
    case $result in
        0) verdict=equivalent ;;
        1) verdict="NOT EQUIVALENT" ;;
        2) verdict="no answer within $EQ_WALL_S s" ;;
        *) verdict="refused or failed, see $dir/run.log" ;;
    esac
    printf "%-16s %8s %4s %6s %8s  %s\n" "$unit" "$cells" "$xreads" "$result" "$seconds" "$verdict" \
        | tee "$dir/verdict.txt"
}

mkdir -p "$build"
test -f "$netlist" || { echo "eq_units: no netlist $netlist"; exit 4; }
checked=""
for unit in glue $units; do
    if [ -z "$EQ_ONLY" ] || echo " $EQ_ONLY " | grep -q " $unit "; then
        checked="$checked $unit"
    fi
done

# Run up to EQ_JOBS checks at a time
running=0
for unit in $checked; do
    if [ $running -ge "$EQ_JOBS" ]; then
        wait -n
        running=$((running - 1))
    fi
    check_unit "$unit" &
    running=$((running + 1))
done
wait

# Gather the verdicts in unit order
summary=$build/summary.txt
status=0
{
    echo "eq_units: $netlist, $(stat -c %y "$netlist" | cut -d. -f1), golden_x $EQ_GOLDEN_X"
    printf "%-16s %8s %4s %6s %8s  %s\n" unit cells x exit seconds verdict
    for unit in $checked; do
        if [ -f "$build/$unit/verdict.txt" ]; then
            cat "$build/$unit/verdict.txt"
        else
            printf "%-16s %8s %4s %6s %8s  %s\n" "$unit" - - - - "not run"
        fi
    done
} > "$summary"
cat "$summary"
for unit in $checked; do
    grep -q "^$unit .* 0 .* equivalent$" "$build/$unit/verdict.txt" 2>/dev/null || status=1
done
exit $status
