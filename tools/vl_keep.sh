#!/usr/bin/env bash
# Verilator image clean-up
#
# Usage: tools/vl_keep.sh OBJDIR PREFIX DEPFILE
set -euo pipefail

obj=$1
prefix=$2
depfile=$3
binary=$obj/$prefix
verilator_deps=$obj/${prefix}__ver.d

test -x "$binary" || { echo "vl_keep: $binary is missing"; exit 1; }
test -s "$verilator_deps" || { echo "vl_keep: $verilator_deps is missing, so no rebuild check can be written"; exit 1; }

# Collect the inputs of Verilator, then the C sources and headers of the
# compile. Relative paths in the compiler's lists name generated files in
# OBJDIR, so only absolute ones are kept.
list=$depfile.list
{
    sed -e 's/^[^:]*://' -e 's/\\$//' "$verilator_deps" | tr ' \t' '\n\n'
    for compiler_deps in "$obj"/*.d; do
        test "$compiler_deps" = "$verilator_deps" && continue
        sed -e 's/^[^:]*://' -e 's/\\$//' "$compiler_deps" | tr ' \t' '\n\n' | grep '^/' || true
    done
} | sed '/^$/d' | sort -u > "$list"
test -s "$list" || { echo "vl_keep: no sources found for $binary"; exit 1; }

# Write the rule, with an empty rule for each input so that a deleted source
# rebuilds the image instead of stopping make
{
    echo "$binary: \\"
    sed -e 's/^/ /' -e 's/$/ \\/' "$list"
    echo
    sed -e 's/$/:/' "$list"
} > "$depfile.next"
mv "$depfile.next" "$depfile"
echo "vl_keep: $(wc -l < "$list") inputs of $prefix in $depfile"
rm -f "$list"

# Delete the objects, precompiled headers and generated C++, which nothing
# reads once the binary is linked
before=$(du -sm "$obj" | cut -f1)
find "$obj" -maxdepth 1 -type f ! -name "$prefix" ! -name "${prefix}__ver.d" ! -name "${prefix}__verFiles.dat" \
    \( -name '*.o' -o -name '*.a' -o -name '*.gch' -o -name '*.d' -o -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) \
    -delete
after=$(du -sm "$obj" | cut -f1)
echo "vl_keep: $prefix kept in $after MB of $before MB"
