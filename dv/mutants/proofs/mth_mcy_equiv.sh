#!/bin/bash
set -u

sby_file=$1
ids=($MUTATIONS)
: > output.txt

while read -r index mutation; do
  echo "$index $mutation" > mutation.txt
  rm -rf proof mutated.il

  # MUTATED DESIGN
  if ! bash "$SCRIPTS/create_mutated.sh" -i mutation.txt -o mutated.il -d ../../database/design.il; then
    echo "$index UNKNOWN" >> output.txt
    continue
  fi

  # PROOF
  cp "$sby_file" proof.sby
  if sby -f -d proof proof.sby; then
    status=PASS
  elif [ -e proof/FAIL ]; then
    status=FAIL
  elif [ -e proof/TIMEOUT ]; then
    status=TIMEOUT
  else
    status=UNKNOWN
  fi
  # The task folder is removed when mcy ends, so the proof log is kept in the project.
  cp proof/logfile.txt "$PRJDIR/proof_${ids[index - 1]}.log"
  echo "$index $status" >> output.txt
done < input.txt
